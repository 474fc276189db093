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
prove: read_slang -I . -U SYNTHESIS --top lr_tln_formal lr_spram.v lr_mon_fifo.v lr_tln_port.v lr_tln_formal.sv
cover: read_slang -I . -U SYNTHESIS -D COVER --top lr_tln_formal lr_spram.v lr_mon_fifo.v lr_tln_port.v lr_tln_formal.sv
prep -top lr_tln_formal
setundef -anyseq

[files]
../../rtl/include/lr_defs.vh
../../rtl/common/lr_spram.v
../../rtl/mon/lr_mon_fifo.v
../../rtl/tln/lr_tln_port.v
lr_tln_formal.sv
