+define+RNV_MACROS
-f dv/models/macros.f
-f dv/ftl/tb.f
