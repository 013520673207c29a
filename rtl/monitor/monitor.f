rtl/monitor/jnp_monitor_pkg.sv
rtl/monitor/jnp_monitor_tally.sv
rtl/monitor/jnp_monitor_choice.sv
rtl/monitor/jnp_monitor.sv
