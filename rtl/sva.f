rtl/sva/jnp_common_sva.sv
