rtl/hep_pkg.sv
-f rtl/common/macro_models/macro_models.f
+incdir+dv/env
+incdir+dv/top
dv/env/hep_tb_if.sv
dv/env/hep_env_pkg.sv
dv/top/hep_top_tests.sv
dv/top/tb_hep.sv
dv/gate/hep_top_gates.sv
dv/gate/tb_gate_reset.sv
