+incdir+dv/include
rtl/common/lr_tpram.v
dv/common/lr_tpram_tb.sv
