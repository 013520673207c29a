rtl/dist/jnp_dist_rows.sv
rtl/dist/jnp_dist_weights.sv
rtl/dist/jnp_dist_credits.sv
rtl/dist/jnp_dist_walker.sv
rtl/dist/jnp_dist_pixels.sv
rtl/dist/jnp_dist_patch_odd.sv
rtl/dist/jnp_dist_patch.sv
rtl/dist/jnp_dist.sv
