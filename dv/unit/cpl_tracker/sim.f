rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/common/hep_common_sva.f
-f rtl/pcie/hep_cpl_tracker.f
-f rtl/pcie/hep_cpl_tracker_sva.f
dv/unit/cpl_tracker/tb_hep_cpl_tracker.sv
dv/unit/cpl_tracker/tb_hep_cpl_tracker_race.sv
dv/unit/cpl_tracker/tb_hep_cpl_tracker_notice.sv
