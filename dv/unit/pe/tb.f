-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/pe/pe.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_pe_sva.sv
rtl/sva/jnp_cover_sva.sv
dv/unit/pe/tb_pe_array.sv
