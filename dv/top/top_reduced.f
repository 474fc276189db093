// Top-level image of the reduced build for the map limit and commit tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_REDUCED
-f dv/top/top_small.f
