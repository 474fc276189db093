[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
prep -top lr_map_formal
memory_map
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
../../rtl/include/lr_defs.vh
../../rtl/common/lr_spram.v
../../rtl/common/lr_tpram.v
../../rtl/arb/lr_arb_rr.v
../../rtl/map/lr_map_pipe.v
../../rtl/map/lr_map_port.v
../../rtl/map/lr_map.v
lr_map_formal.sv
