// Top-level image of the share and fair-share tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_SHARE
+define+LR_TB_GROUP_FAIR
-f dv/top/top.f
