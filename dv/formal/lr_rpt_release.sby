[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -I . -U SYNTHESIS --top lr_rpt_release_formal lr_spram.v lr_arb_rr.v lr_rpt_update.v lr_rpt_issue.v lr_rpt_rmw.v lr_rpt_ingest.v lr_rpt_fifo.v lr_rpt_port.v lr_rpt.v lr_rpt_release_formal.sv
cover: read_slang -I . -U SYNTHESIS -D COVER --top lr_rpt_release_formal lr_spram.v lr_arb_rr.v lr_rpt_update.v lr_rpt_issue.v lr_rpt_rmw.v lr_rpt_ingest.v lr_rpt_fifo.v lr_rpt_port.v lr_rpt.v lr_rpt_release_formal.sv
prep -top lr_rpt_release_formal
setundef -anyseq

[files]
../../rtl/include/lr_defs.vh
../../rtl/include/lr_rpt_defs.vh
../../rtl/common/lr_spram.v
../../rtl/arb/lr_arb_rr.v
../../rtl/rpt/lr_rpt_update.v
../../rtl/rpt/lr_rpt_issue.v
../../rtl/rpt/lr_rpt_rmw.v
../../rtl/rpt/lr_rpt_ingest.v
../../rtl/rpt/lr_rpt_fifo.v
../../rtl/rpt/lr_rpt_port.v
../../rtl/rpt/lr_rpt.v
lr_rpt_release_formal.sv
