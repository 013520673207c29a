rtl/spad/jnp_spad_arb.sv
rtl/spad/jnp_spad_bank.sv
rtl/spad/jnp_spad.sv
