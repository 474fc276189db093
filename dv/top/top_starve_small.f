// Top-level image of the reduced build for the starved-share and sharing-rules tests
+define+LR_TB_SPLIT
+define+LR_TB_GROUP_STARVE
-f dv/top/top_small.f
