[tasks]
writes
reads
drain
abort

[options]
writes: mode prove
reads: mode bmc
reads: depth 16
drain: mode bmc
drain: depth 24
abort: mode bmc
abort: depth 24
timeout 900

[engines]
writes: abc pdr
reads: abc bmc3
drain: abc bmc3
abort: abc bmc3

[script]
writes: read_slang --top jnp_dma_formal -G CHECK="writes" jnp_pkg.sv jnp_dma_if.sv jnp_spad_if.sv jnp_err_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_dma_pkg.sv jnp_dma_rows.sv jnp_dma_bursts.sv jnp_dma_rd.sv jnp_dma_ld.sv jnp_dma_st.sv jnp_dma_wr.sv jnp_dma.sv jnp_dma_formal.sv
reads: read_slang --top jnp_dma_formal -G CHECK="reads" jnp_pkg.sv jnp_dma_if.sv jnp_spad_if.sv jnp_err_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_dma_pkg.sv jnp_dma_rows.sv jnp_dma_bursts.sv jnp_dma_rd.sv jnp_dma_ld.sv jnp_dma_st.sv jnp_dma_wr.sv jnp_dma.sv jnp_dma_formal.sv
drain: read_slang --top jnp_dma_formal -G CHECK="drain" jnp_pkg.sv jnp_dma_if.sv jnp_spad_if.sv jnp_err_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_dma_pkg.sv jnp_dma_rows.sv jnp_dma_bursts.sv jnp_dma_rd.sv jnp_dma_ld.sv jnp_dma_st.sv jnp_dma_wr.sv jnp_dma.sv jnp_dma_formal.sv
abort: read_slang -D QUIET_IN_DRAIN --top jnp_dma_formal -G CHECK="abort" jnp_pkg.sv jnp_dma_if.sv jnp_spad_if.sv jnp_err_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_dma_pkg.sv jnp_dma_rows.sv jnp_dma_bursts.sv jnp_dma_rd.sv jnp_dma_ld.sv jnp_dma_st.sv jnp_dma_wr.sv jnp_dma.sv jnp_dma_formal.sv
prep -top jnp_dma_formal

[files]
build/formal/small/jnp_pkg.sv
rtl/common/jnp_dma_if.sv
rtl/common/jnp_spad_if.sv
rtl/common/jnp_err_if.sv
rtl/common/jnp_fifo.sv
formal/stubs/jnp_ram_1r1w.sv
rtl/dma/jnp_dma_pkg.sv
formal/stubs/jnp_dma_rows.sv
formal/stubs/jnp_dma_bursts.sv
rtl/dma/jnp_dma_rd.sv
formal/stubs/jnp_dma_ld.sv
formal/stubs/jnp_dma_st.sv
rtl/dma/jnp_dma_wr.sv
rtl/dma/jnp_dma.sv
formal/jnp_dma_formal.sv
