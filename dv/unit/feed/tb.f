-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/seq/seq.f
-f rtl/recoder/recoder.f
-f rtl/monitor/monitor.f
-f rtl/dist/dist.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_seq_sva.sv
rtl/sva/jnp_recoder_sva.sv
rtl/sva/jnp_monitor_sva.sv
rtl/sva/jnp_dist_sva.sv
dv/unit/feed/tb_feed.sv
