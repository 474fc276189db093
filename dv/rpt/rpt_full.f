-f dv/rpt/rpt.f
dv/rpt/lr_rpt_full_tb.sv
