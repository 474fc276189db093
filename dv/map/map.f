+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_spram.v
rtl/common/lr_tpram.v
rtl/arb/lr_arb_rr.v
rtl/map/lr_map_pipe.v
rtl/map/lr_map_port.v
rtl/map/lr_map.v
dv/map/lr_map_tb.sv
dv/sva/lr_map_sva.sv
