-f rtl/common/common.f
-f rtl/common/macros_sim.f
-f rtl/dma/dma.f
rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_dma_sva.sv
dv/unit/dma/jnp_dma_axi_mem.sv
dv/unit/dma/jnp_dma_spad_model.sv
dv/unit/dma/jnp_dma_tb.sv
