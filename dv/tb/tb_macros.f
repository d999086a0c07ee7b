+define+RNV_MACROS
-f dv/models/macros.f
-f dv/tb/tb.f
