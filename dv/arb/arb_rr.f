+incdir+rtl/include
+incdir+dv/include
rtl/arb/lr_arb_rr.v
dv/arb/lr_arb_rr_tb.sv
