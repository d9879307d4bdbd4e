rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/eth/hep_classify.f
-f rtl/eth/hep_classify_sva.f
dv/unit/classify/tb_classify.sv
