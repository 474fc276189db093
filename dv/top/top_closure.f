// Top-level image of the closure tests and of the commit test beside the map job
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_CLOSURE
+define+LR_TB_GROUP_REDUCED
+define+LR_TB_INGEST_PROBE
dv/top/lr_top_tb_probe.sv
-f dv/top/top.f
