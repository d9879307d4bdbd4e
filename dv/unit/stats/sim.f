rtl/hep_pkg.sv
-f rtl/common/hep_common.f
-f rtl/eth/hep_stats.f
-f rtl/eth/hep_stats_sva.f
dv/unit/stats/tb_hep_stats.sv
