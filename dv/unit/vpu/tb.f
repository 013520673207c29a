-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/vpu/vpu.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_vpu_sva.sv
dv/unit/vpu/vpu_ref_pkg.sv
dv/unit/vpu/vpu_spad_model.sv
dv/unit/vpu/tb_vpu.sv
