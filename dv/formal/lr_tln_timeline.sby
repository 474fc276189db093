[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -I . -U SYNTHESIS --top lr_tln_formal lr_tpram.v lr_arb_rr.v lr_tln.v lr_tln_formal.sv
cover: read_slang -I . -U SYNTHESIS -D COVER --top lr_tln_formal lr_tpram.v lr_arb_rr.v lr_tln.v lr_tln_formal.sv
prep -top lr_tln_formal
setundef -anyseq

[files]
../../rtl/include/lr_defs.vh
../../rtl/common/lr_tpram.v
../../rtl/arb/lr_arb_rr.v
../../rtl/tln/lr_tln.v
lr_tln_formal.sv
