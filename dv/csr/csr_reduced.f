+incdir+rtl/include
+incdir+dv/include
+incdir+dv/csr
+define+CSR_TB_SMALL
+define+CSR_TB_REDUCED
rtl/common/lr_spram.v
rtl/common/lr_tpram.v
rtl/csr/lr_csr_slice.v
rtl/csr/lr_csr_scan.v
rtl/csr/lr_csr_store.v
rtl/csr/lr_csr_port.v
rtl/csr/lr_csr_read.v
rtl/csr/lr_csr.v
dv/csr/lr_csr_apb_bfm.sv
dv/csr/lr_csr_arb_model.sv
dv/csr/lr_csr_ur_bfm.sv
dv/csr/lr_csr_tb.sv
