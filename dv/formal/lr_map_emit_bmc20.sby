[tasks]
region bmc
reader bmc
order_port0 bmc
order_port1 bmc
replay bmc
cutoff bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
region: read_slang -I . -G CHECK_GROUPS=5'b01000 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
reader: read_slang -I . -G CHECK_GROUPS=5'b10000 -G ASSUME_LEMMAS=2'b01 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
order_port0: read_slang -I . -G CHECK_GROUPS=5'b00001 -G CHECK_PORTS=2'b01 -G ASSUME_LEMMAS=2'b11 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
order_port1: read_slang -I . -G CHECK_GROUPS=5'b00001 -G CHECK_PORTS=2'b10 -G ASSUME_LEMMAS=2'b11 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
replay: read_slang -I . -G CHECK_GROUPS=5'b00100 -G ASSUME_LEMMAS=2'b11 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
cutoff: read_slang -I . -G CHECK_GROUPS=5'b00010 -G ASSUME_LEMMAS=2'b11 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
cover: read_slang -I . -G CHECK_GROUPS=5'b00000 --top lr_map_formal lr_spram.v lr_tpram.v lr_arb_rr.v lr_map_pipe.v lr_map_port.v lr_map.v lr_map_formal.sv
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
