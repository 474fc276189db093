+define+SYNTHESIS
-f dv/macros/macros.f
-f dv/common/tpram.f
