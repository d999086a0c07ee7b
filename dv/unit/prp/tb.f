--timescale 1ns/1ps
+incdir+rtl/include
rtl/common/rnv_rr_arb.v
rtl/common/rnv_ram_sp.v
rtl/rnv_prp_check.v
rtl/rnv_prp_issue.v
rtl/rnv_prp_list.v
rtl/rnv_prp_res.v
rtl/rnv_prp.v
dv/checkers/rnv_prp_checker.sv
dv/unit/prp/tb_prp.sv
