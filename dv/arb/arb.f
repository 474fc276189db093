+incdir+rtl/include
+incdir+dv/include
rtl/arb/lr_arb_rr.v
rtl/arb/lr_arb.v
dv/arb/lr_arb_tb.sv
