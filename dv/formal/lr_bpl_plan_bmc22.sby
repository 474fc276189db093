[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 22

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . -U SYNTHESIS --top lr_bpl_formal lr_spram.v lr_tpram.v lr_bpl_ingest.v lr_bpl_layout.v lr_bpl_walk.v lr_bpl.v lr_bpl_formal.sv
prep -top lr_bpl_formal
memory_map
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
../../rtl/include/lr_defs.vh
../../rtl/include/lr_bpl_defs.vh
../../rtl/common/lr_spram.v
../../rtl/common/lr_tpram.v
../../rtl/bpl/lr_bpl_ingest.v
../../rtl/bpl/lr_bpl_layout.v
../../rtl/bpl/lr_bpl_walk.v
../../rtl/bpl/lr_bpl.v
lr_bpl_formal.sv
