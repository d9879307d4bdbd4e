rtl/hep_pkg.sv
-f rtl/eth/hep_acl.f
-f rtl/eth/hep_acl_sva.f
dv/unit/acl/tb_hep_acl.sv
