rtl/regs/jnp_regs.sv
