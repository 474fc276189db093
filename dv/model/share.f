+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
dv/model/lr_model_share_tb.sv
