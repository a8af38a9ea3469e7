+define+CW_SIZE_REDUCED
-f dv/top/model/model.f
+incdir+dv/top/tests/quiesce
dv/top/tests/quiesce/tb_quiesce.sv
dv/top/tests/quiesce_reduced/tb_quiesce_reduced.sv
