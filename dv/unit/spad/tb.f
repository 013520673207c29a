-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/spad/spad.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_spad_sva.sv
rtl/sva/jnp_cover_sva.sv
dv/unit/spad/jnp_spad_tb_pkg.sv
dv/unit/spad/jnp_spad_tb.sv
