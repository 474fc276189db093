// Top-level image of the closure tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_CLOSURE
-f dv/top/top.f
