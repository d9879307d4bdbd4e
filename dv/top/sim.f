-f rtl/hep.f
-f rtl/hep_sva.f
+incdir+dv/env
+incdir+dv/top
dv/env/hep_tb_if.sv
dv/env/hep_env_pkg.sv
dv/top/hep_top_tests.sv
dv/top/tb_hep.sv
dv/top/tb_hep_env.sv
