-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/acc/acc.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_acc_sva.sv
rtl/sva/jnp_cover_sva.sv
dv/unit/acc/tb_acc.sv
