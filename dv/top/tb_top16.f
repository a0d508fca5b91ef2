+define+TB_NUM_PORTS=16
-f dv/top/tb_top.f
