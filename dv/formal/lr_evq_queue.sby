[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -I . -U SYNTHESIS --top lr_evq_formal lr_tpram.v lr_evq_port.v lr_evq_formal.sv
cover: read_slang -I . -U SYNTHESIS -D COVER --top lr_evq_formal lr_tpram.v lr_evq_port.v lr_evq_formal.sv
prep -top lr_evq_formal
setundef -anyseq

[files]
../../rtl/include/lr_defs.vh
../../rtl/include/lr_evq_defs.vh
../../rtl/common/lr_tpram.v
../../rtl/evq/lr_evq_port.v
lr_evq_formal.sv
