-f dv/top/model/model.f
+incdir+dv/top/tests/quiesce
dv/top/tests/quiesce/tb_quiesce.sv
