+define+RNV_MACROS
-f dv/models/macros.f
-f dv/ftl/unit/blk/tb.f
