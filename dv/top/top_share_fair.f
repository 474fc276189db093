// Top-level image of the share, fair-share, starved-share and APB tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_SHARE
+define+LR_TB_GROUP_FAIR
+define+LR_TB_GROUP_APB
+define+LR_TB_GROUP_STARVE
-f dv/top/top.f
