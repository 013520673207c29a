rtl/pe/jnp_pe_decode.sv
rtl/pe/jnp_pe_mac.sv
rtl/pe/jnp_pe.sv
rtl/pe/jnp_pe_array.sv
