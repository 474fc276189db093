+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
+incdir+dv/top
-f rtl/lr_top.f
dv/bfm/lr_apb_bfm.sv
dv/bfm/lr_strobe_bfm.sv
dv/bfm/lr_dn_framer_bfm.sv
dv/bfm/lr_up_framer_bfm.sv
dv/bfm/lr_rx_wrapper_bfm.sv
dv/bfm/lr_watchdog.sv
dv/model/lr_model.sv
dv/top/lr_top_tb.sv
