rtl/common/jnp_pkg.sv
rtl/common/jnp_bias_if.sv
rtl/common/jnp_choice_if.sv
rtl/common/jnp_csr_if.sv
rtl/common/jnp_ctl_if.sv
rtl/common/jnp_dma_if.sv
rtl/common/jnp_drain_if.sv
rtl/common/jnp_err_if.sv
rtl/common/jnp_job_if.sv
rtl/common/jnp_mag_if.sv
rtl/common/jnp_out_if.sv
rtl/common/jnp_ring_if.sv
rtl/common/jnp_slice_if.sv
rtl/common/jnp_spad_if.sv
rtl/common/jnp_spec_if.sv
rtl/common/jnp_stats_if.sv
rtl/common/jnp_tile_if.sv
rtl/common/jnp_word_if.sv
rtl/common/jnp_secded_pkg.sv
rtl/common/jnp_secded137_enc.sv
rtl/common/jnp_secded137_dec.sv
rtl/common/jnp_secded39_enc.sv
rtl/common/jnp_secded39_dec.sv
rtl/common/jnp_ram_sp.sv
rtl/common/jnp_ram_1r1w.sv
rtl/common/jnp_fifo.sv
rtl/common/jnp_skid.sv
rtl/common/jnp_reset_stage.sv
