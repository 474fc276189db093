+incdir+rtl/include
+incdir+dv/include
rtl/common/lr_tpram.v
rtl/qwn/lr_qwn_queue.v
rtl/qwn/lr_qwn_check.v
rtl/qwn/lr_qwn_port.v
rtl/qwn/lr_qwn.v
dv/qwn/lr_qwn_tb.sv
