+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
+define+LR_TB_SMALL
dv/model/lr_model_share_tb.sv
