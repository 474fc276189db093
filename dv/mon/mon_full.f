+define+LR_MON_TB_FULL
-f dv/mon/mon.f
