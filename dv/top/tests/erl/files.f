-f dv/top/model/model.f
+incdir+dv/top/tests/erl
+incdir+dv/top/tests/multi
dv/top/tests/erl/tb_erl.sv
