+incdir+dv/unit/xlate
rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/xlate/hep_xlate.f
-f rtl/xlate/hep_xlate_sva.f
dv/unit/xlate/tb_hep_xlate_model.sv
dv/unit/xlate/tb_hep_xlate.sv
