-f rtl/common/common.f
-f rtl/recoder/recoder.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_recoder_sva.sv
dv/unit/recoder/tb_recoder.sv
