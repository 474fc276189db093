+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_spram.v
rtl/common/lr_tpram.v
rtl/arb/lr_arb_rr.v
rtl/mon/lr_mon_fifo.v
rtl/mon/lr_mon_count.v
rtl/mon/lr_mon_match.v
rtl/mon/lr_mon.v
rtl/tln/lr_tln.v
dv/mon/lr_mon_tb.sv
