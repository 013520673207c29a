rtl/sva/jnp_common_sva.sv
rtl/sva/jnp_regs_sva.sv
rtl/sva/jnp_cmd_sva.sv
rtl/sva/jnp_dma_sva.sv
rtl/sva/jnp_spad_sva.sv
rtl/sva/jnp_seq_sva.sv
rtl/sva/jnp_recoder_sva.sv
rtl/sva/jnp_monitor_sva.sv
rtl/sva/jnp_dist_sva.sv
rtl/sva/jnp_pe_sva.sv
rtl/sva/jnp_acc_sva.sv
rtl/sva/jnp_vpu_sva.sv
rtl/sva/jnp_cover_sva.sv
rtl/sva/jnp_drain_sva.sv
