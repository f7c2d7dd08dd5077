-f rtl/sim.f
-f tb/common/env.f
tb/common/bedrock_ref_pkg.sv
tb/top_reset/top_reset_pm_watch.sv
tb/top_reset/top_reset_ram_watch.sv
tb/top_reset/tb_top_reset.sv
