+define+HK_LP64
-f dv/tb/tb_top.f
