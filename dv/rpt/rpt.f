+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_spram.v
rtl/arb/lr_arb_rr.v
rtl/rpt/lr_rpt.v
rtl/rpt/lr_rpt_port.v
rtl/rpt/lr_rpt_fifo.v
rtl/rpt/lr_rpt_ingest.v
rtl/rpt/lr_rpt_issue.v
rtl/rpt/lr_rpt_rmw.v
rtl/rpt/lr_rpt_update.v
dv/rpt/lr_rpt_tb.sv
