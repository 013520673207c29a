-f rtl/common/common.f
-f rtl/common/macros_sim.f
rtl/seq/jnp_feed_pkg.sv
-f rtl/monitor/monitor.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_monitor_sva.sv
rtl/sva/jnp_cover_sva.sv
dv/unit/monitor/tb_monitor.sv
