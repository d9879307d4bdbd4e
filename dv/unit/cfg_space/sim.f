rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/pcie/hep_cfg_space.f
-f rtl/pcie/hep_cfg_space_sva.f
dv/unit/cfg_space/tb_cfg_space.sv
