[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -I . --top lr_evq_formal lr_evq_port.v lr_evq_formal.sv
cover: read_slang -I . -D COVER --top lr_evq_formal lr_evq_port.v lr_evq_formal.sv
prep -top lr_evq_formal

[files]
../../rtl/include/lr_defs.vh
../../rtl/include/lr_evq_defs.vh
../../rtl/evq/lr_evq_port.v
lr_evq_formal.sv
