rtl/recoder/jnp_recoder.sv
