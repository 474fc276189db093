// Top-level image of the reduced build for the map limit, commit and starved-share tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_REDUCED
+define+LR_TB_GROUP_STARVE
-f dv/top/top_small.f
