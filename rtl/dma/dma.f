rtl/dma/jnp_dma_pkg.sv
rtl/dma/jnp_dma_rows.sv
rtl/dma/jnp_dma_bursts.sv
rtl/dma/jnp_dma_align.sv
rtl/dma/jnp_dma_rd.sv
rtl/dma/jnp_dma_ld.sv
rtl/dma/jnp_dma_st.sv
rtl/dma/jnp_dma_wr.sv
rtl/dma/jnp_dma.sv
