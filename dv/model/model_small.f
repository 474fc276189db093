+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
+define+LR_TB_SMALL
dv/bfm/lr_dn_framer_bfm.sv
dv/model/lr_model_tb.sv
