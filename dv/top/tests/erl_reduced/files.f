+define+CW_SIZE_REDUCED
-f dv/top/model/model.f
+incdir+dv/top/tests/erl
+incdir+dv/top/tests/multi
dv/top/tests/erl/tb_erl.sv
dv/top/tests/erl_reduced/tb_erl_reduced.sv
