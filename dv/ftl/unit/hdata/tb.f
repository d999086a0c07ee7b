+incdir+rtl/ftl/include
rtl/common/rnv_skid.v
rtl/common/rnv_find.v
rtl/ftl/rnv_ftl_hdata_in.v
rtl/ftl/rnv_ftl_hdata_out.v
rtl/ftl/rnv_ftl_hdata.v
dv/ftl/checkers/rnv_ftl_hdata_checker.sv
dv/ftl/unit/hdata/tb_hdata.sv
