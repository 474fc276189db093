// Unit image of the reduced build
+define+LR_TB_SMALL
-f dv/asg/asg.f
