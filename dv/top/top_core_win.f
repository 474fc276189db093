// Top-level image of the core and window tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_CORE
+define+LR_TB_GROUP_WIN
-f dv/top/top.f
