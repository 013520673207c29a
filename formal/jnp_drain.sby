[tasks]
seq
act
wgt
upper
recoder
dist
monitor

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
seq: read_slang --top jnp_drain_formal -G UNIT="seq" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_feed_pkg.sv jnp_seq_plan_stub.sv jnp_seq_queue.sv jnp_seq_fetch.sv jnp_seq_act_stub.sv jnp_seq_wgt_stub.sv jnp_seq.sv jnp_drain_formal.sv
act: read_slang --top jnp_drain_formal -G UNIT="act" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_feed_pkg.sv jnp_seq_act.sv jnp_drain_formal.sv
wgt: read_slang --top jnp_drain_formal -G UNIT="wgt" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_feed_pkg.sv jnp_seq_wgt.sv jnp_drain_formal.sv
upper: read_slang --top jnp_drain_formal -G UNIT="upper" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_feed_pkg.sv jnp_seq_wgt.sv jnp_drain_formal.sv
recoder: read_slang --top jnp_drain_formal -G UNIT="recoder" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_feed_pkg.sv jnp_recoder.sv jnp_drain_formal.sv
dist: read_slang --top jnp_drain_formal -G UNIT="dist" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_ring_if.sv jnp_mag_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_feed_pkg.sv jnp_seq_plan_stub.sv jnp_dist_rows_stub.sv jnp_dist_patch_stub.sv jnp_dist.sv jnp_drain_formal.sv
monitor: read_slang --top jnp_drain_formal -G UNIT="monitor" jnp_pkg.sv jnp_ctl_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_choice_if.sv jnp_spad_if.sv jnp_word_if.sv jnp_slice_if.sv jnp_tile_if.sv jnp_spec_if.sv jnp_fifo.sv jnp_ram_1r1w.sv jnp_feed_pkg.sv jnp_monitor_pkg.sv jnp_monitor_tally.sv jnp_monitor_choice.sv jnp_monitor.sv jnp_drain_formal.sv
prep -top jnp_drain_formal

[files]
rtl/common/jnp_pkg.sv
rtl/common/jnp_ctl_if.sv
rtl/common/jnp_csr_if.sv
rtl/common/jnp_stats_if.sv
rtl/common/jnp_choice_if.sv
rtl/common/jnp_spad_if.sv
rtl/common/jnp_word_if.sv
rtl/common/jnp_slice_if.sv
rtl/common/jnp_tile_if.sv
rtl/common/jnp_spec_if.sv
rtl/common/jnp_ring_if.sv
rtl/common/jnp_mag_if.sv
rtl/common/jnp_fifo.sv
formal/stubs/jnp_ram_1r1w.sv
rtl/seq/jnp_feed_pkg.sv
rtl/seq/jnp_seq_queue.sv
rtl/seq/jnp_seq_fetch.sv
rtl/seq/jnp_seq_act.sv
rtl/seq/jnp_seq_wgt.sv
rtl/seq/jnp_seq.sv
jnp_seq_act_stub.sv formal/stubs/jnp_seq_act.sv
jnp_seq_wgt_stub.sv formal/stubs/jnp_seq_wgt.sv
rtl/recoder/jnp_recoder.sv
jnp_seq_plan_stub.sv formal/stubs/jnp_seq_plan.sv
jnp_dist_rows_stub.sv formal/stubs/jnp_dist_rows.sv
jnp_dist_patch_stub.sv formal/stubs/jnp_dist_patch.sv
rtl/dist/jnp_dist.sv
rtl/monitor/jnp_monitor_pkg.sv
rtl/monitor/jnp_monitor_tally.sv
rtl/monitor/jnp_monitor_choice.sv
rtl/monitor/jnp_monitor.sv
formal/jnp_drain_formal.sv
