-f rtl/jnp.f
-f rtl/common/macros_sim.f
-f rtl/sva.f
-f dv/tb/tb_files.f
dv/model/jnp_model.c
dv/model/jnp_model_dpi.c
