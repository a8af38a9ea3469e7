+define+CW_SIZE_REDUCED
-f dv/top/model/model.f
+incdir+dv/top/tests/top
dv/top/tests/top/tb_top.sv
dv/top/tests/top_reduced/tb_top_reduced.sv
