+define+CSR_TB_SMALL
+define+CSR_TB_REDUCED
-f dv/csr/csr.f
