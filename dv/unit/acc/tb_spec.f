-f rtl/common/common.f
-f rtl/common/macros_sim.f
rtl/acc/jnp_acc_pkg.sv
rtl/acc/jnp_acc_bias.sv
rtl/acc/jnp_acc_spec.sv
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_acc_sva.sv
rtl/sva/jnp_cover_sva.sv
dv/unit/acc/tb_acc_spec.sv
