+incdir+dv/include
rtl/common/lr_spram.v
dv/common/lr_spram_tb.sv
