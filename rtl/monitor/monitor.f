rtl/monitor/jnp_monitor.sv
