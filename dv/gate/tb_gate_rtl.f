-f rtl/jnp.f
-f rtl/common/macros_sim.f
-f rtl/sva.f
-f dv/gate/tb_gate.f
