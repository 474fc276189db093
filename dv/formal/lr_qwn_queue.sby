[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I . --top lr_qwn_formal lr_qwn_queue.v lr_qwn_formal.sv
cover: read_slang -I . -D COVER --top lr_qwn_formal lr_qwn_queue.v lr_qwn_formal.sv
prep -top lr_qwn_formal
memory_map
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
../../rtl/include/lr_qwn_defs.vh
../../rtl/qwn/lr_qwn_queue.v
lr_qwn_formal.sv
