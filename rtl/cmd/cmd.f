rtl/cmd/jnp_cmd_fetch.sv
rtl/cmd/jnp_cmd_check.sv
rtl/cmd/jnp_cmd_phase.sv
rtl/cmd/jnp_cmd.sv
