+incdir+rtl/include
+incdir+dv/include
+incdir+dv/model
rtl/common/lr_spram.v
rtl/common/lr_tpram.v
rtl/bpl/lr_bpl_ingest.v
rtl/bpl/lr_bpl_layout.v
rtl/bpl/lr_bpl_walk.v
rtl/bpl/lr_bpl.v
dv/bpl/lr_bpl_tb.sv
