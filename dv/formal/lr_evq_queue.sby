[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang -I . --top lr_evq_formal lr_tpram.v lr_evq.v lr_evq_formal.sv
cover: read_slang -I . -D COVER --top lr_evq_formal lr_tpram.v lr_evq.v lr_evq_formal.sv
prep -top lr_evq_formal

[files]
../../rtl/include/lr_defs.vh
../../rtl/include/lr_regs.vh
../../rtl/include/lr_evq_defs.vh
../../rtl/common/lr_tpram.v
../../rtl/evq/lr_evq.v
lr_evq_formal.sv
