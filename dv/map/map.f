+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_spram.v
rtl/map/lr_map_reader.v
rtl/map/lr_map_port.v
rtl/map/lr_map.v
dv/map/lr_map_tb.sv
