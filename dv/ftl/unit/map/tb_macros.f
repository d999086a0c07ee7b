+define+RNV_MACROS
-f dv/models/macros.f
-f dv/ftl/unit/map/tb.f
