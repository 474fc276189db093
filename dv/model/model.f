+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
dv/bfm/lr_dn_framer_bfm.sv
dv/model/lr_model_tb.sv
