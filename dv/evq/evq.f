+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_tpram.v
rtl/evq/lr_evq_port.v
rtl/evq/lr_evq.v
dv/evq/lr_evq_tb.sv
