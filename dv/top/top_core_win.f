// Top-level image of the core, window and port timing tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_CORE
+define+LR_TB_GROUP_WIN
+define+LR_TB_GROUP_PORTS
-f dv/top/top.f
