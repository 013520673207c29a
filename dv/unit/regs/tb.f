-f rtl/common/common.f
-f rtl/regs/regs.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_regs_sva.sv
dv/unit/regs/tb_jnp_regs.sv
