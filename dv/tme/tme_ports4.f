+define+TME_TB_FOUR_PORTS
+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_spram.v
rtl/tme/lr_tme_port.v
rtl/tme/lr_tme.v
dv/tme/lr_tme_tb.sv
