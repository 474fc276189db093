[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -I . -U SYNTHESIS --top lr_rpt_formal lr_spram.v lr_arb_rr.v lr_rpt_ingest.v lr_rpt_fifo.v lr_rpt_formal.sv
cover: read_slang -I . -U SYNTHESIS -D COVER --top lr_rpt_formal lr_spram.v lr_arb_rr.v lr_rpt_ingest.v lr_rpt_fifo.v lr_rpt_formal.sv
prep -top lr_rpt_formal
setundef -anyseq

[files]
../../rtl/include/lr_defs.vh
../../rtl/include/lr_rpt_defs.vh
../../rtl/common/lr_spram.v
../../rtl/arb/lr_arb_rr.v
../../rtl/rpt/lr_rpt_ingest.v
../../rtl/rpt/lr_rpt_fifo.v
lr_rpt_formal.sv
