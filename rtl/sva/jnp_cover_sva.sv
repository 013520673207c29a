// Cover points of the test plan, bound into the units of the top level.
module jnp_cmd_cover
  import jnp_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ctl_start,
    input layer_type_e  layer_type,
    input prec_e        act_prec,
    input prec_e        wgt_prec,
    input skip_mode_e   skip_mode,
    input slice_order_e slice_order,
    input pool_mode_e   pool_mode,
    input logic         spec_en,
    input logic         job_done,
    input logic         job_failed,
    input err_code_e    err_code,
    input logic         err_later
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LAYERS STARTED
  c_layer_conv :
  cover property (ctl_start && layer_type == LAYER_CONV);
  c_layer_dwconv :
  cover property (ctl_start && layer_type == LAYER_DWCONV);
  c_layer_matmul :
  cover property (ctl_start && layer_type == LAYER_MATMUL);
  c_layer_eltwise :
  cover property (ctl_start && layer_type == LAYER_ELTWISE);
  c_skip_auto :
  cover property (ctl_start && skip_mode == SKIP_AUTO);
  c_skip_act :
  cover property (ctl_start && skip_mode == SKIP_ACT);
  c_skip_wgt :
  cover property (ctl_start && skip_mode == SKIP_WGT);
  c_order_auto :
  cover property (ctl_start && slice_order == ORDER_AUTO);
  c_order_merged :
  cover property (ctl_start && slice_order == ORDER_MERGED);
  c_order_high_first :
  cover property (ctl_start && slice_order == ORDER_HIGH_FIRST);
  c_pool_none :
  cover property (ctl_start && pool_mode == POOL_NONE);
  c_pool_max :
  cover property (ctl_start && pool_mode == POOL_MAX);
  c_pool_avg :
  cover property (ctl_start && pool_mode == POOL_AVG);
  c_spec_on :
  cover property (ctl_start && spec_en);

  // PRECISION PAIRINGS
  c_int4_x_int4 :
  cover property (ctl_start && act_prec == PREC_INT4 && wgt_prec == PREC_INT4);
  c_int4_x_int8 :
  cover property (ctl_start && act_prec == PREC_INT4 && wgt_prec == PREC_INT8);
  c_int4_x_int16 :
  cover property (ctl_start && act_prec == PREC_INT4 && wgt_prec == PREC_INT16);
  c_int8_x_int4 :
  cover property (ctl_start && act_prec == PREC_INT8 && wgt_prec == PREC_INT4);
  c_int8_x_int8 :
  cover property (ctl_start && act_prec == PREC_INT8 && wgt_prec == PREC_INT8);
  c_int8_x_int16 :
  cover property (ctl_start && act_prec == PREC_INT8 && wgt_prec == PREC_INT16);
  c_int16_x_int4 :
  cover property (ctl_start && act_prec == PREC_INT16 && wgt_prec == PREC_INT4);
  c_int16_x_int8 :
  cover property (ctl_start && act_prec == PREC_INT16 && wgt_prec == PREC_INT8);
  c_int16_x_int16 :
  cover property (ctl_start && act_prec == PREC_INT16 && wgt_prec == PREC_INT16);

  // JOB ENDINGS
  c_job_success :
  cover property (job_done && !job_failed);
  c_err_desc_invalid :
  cover property (job_done && err_code == ERR_DESC_INVALID);
  c_err_axi_read :
  cover property (job_done && err_code == ERR_AXI_READ);
  c_err_axi_write :
  cover property (job_done && err_code == ERR_AXI_WRITE);
  c_err_spad_ded :
  cover property (job_done && err_code == ERR_SPAD_DED);
  c_err_acc_ded :
  cover property (job_done && err_code == ERR_ACC_DED);
  c_err_residue :
  cover property (job_done && err_code == ERR_RESIDUE);
  c_err_watchdog :
  cover property (job_done && err_code == ERR_WATCHDOG);
  c_err_aborted :
  cover property (job_done && err_code == ERR_ABORTED);
  c_err_later :
  cover property (job_done && job_failed && err_later);

endmodule

bind jnp_cmd jnp_cmd_cover u_cmd_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctl_start  (ctl.start),
    .layer_type (ctl.cfg.layer_type),
    .act_prec   (ctl.cfg.act_prec),
    .wgt_prec   (ctl.cfg.wgt_prec),
    .skip_mode  (ctl.cfg.skip_mode),
    .slice_order(ctl.cfg.slice_order),
    .pool_mode  (ctl.cfg.pool_mode),
    .spec_en    (ctl.cfg.spec_en),
    .job_done   (job.done),
    .job_failed (job.failed),
    .err_code   (job.err_code),
    .err_later  (job.err_later != '0)
);

// Mode choices of the monitor.
module jnp_monitor_cover (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic take,
    input logic mode_w,
    input logic high_first
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic taken;  // a choice of the layer was taken
  logic last_mode_w;

  always_ff @(posedge clk) begin
    if (!rst_n || start) taken <= 1'b0;
    else if (take) taken <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (take) last_mode_w <= mode_w;
  end

  c_choice_mode_a :
  cover property (take && !mode_w);
  c_choice_mode_w :
  cover property (take && mode_w);
  c_choice_high_first :
  cover property (take && high_first);
  c_choice_switch :
  cover property (take && taken && mode_w != last_mode_w);

endmodule

bind jnp_monitor jnp_monitor_cover u_monitor_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (ctl.start),
    .take      (choice.valid && choice.ready),
    .mode_w    (choice.mode_w),
    .high_first(choice.high_first)
);

// Speculative drain of the PE array.
module jnp_pe_array_cover (
    input logic clk,
    input logic rst_n,
    input logic decision_wait
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_decision_wait :
  cover property (decision_wait);

endmodule

bind jnp_pe_array jnp_pe_array_cover u_array_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .decision_wait(decision_wait)
);

// Top-pass copy of a PE.
module jnp_pe_cover (
    input logic clk,
    input logic clear,
    input logic snap_wait
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (clear); c_copy_wait :
  cover property (snap_wait);

endmodule

bind jnp_pe jnp_pe_cover u_pe_cover (
    .clk      (clk),
    .clear    (clear),
    .snap_wait(snap_wait)
);

// Speculation decisions and the magnitude sum queue.
module jnp_acc_spec_cover
  import jnp_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  flush,
    input logic  drop_valid,
    input logic  group_drop,
    input logic  tile_dropped,
    input logic  bias_wait,
    input logic  sums_full,
    input logic  owed_wait,
    input logic  beat_take,
    input tile_t tile
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // HIGH-FIRST TILE BEHIND OWED SETS
  // The tile record is compared with the one of the cycle before, because it is stale while no
  // tile is waiting.
  logic  met_owed;
  tile_t held_tile;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) met_owed <= 1'b0;
    else if (owed_wait) met_owed <= 1'b1;
    else if (beat_take || tile != held_tile) met_owed <= 1'b0;
  end

  always_ff @(posedge clk) begin
    held_tile <= tile;
  end

  c_group_dropped :
  cover property (drop_valid && group_drop && !tile_dropped);
  c_tile_dropped :
  cover property (drop_valid && tile_dropped);
  c_bias_wait :
  cover property (bias_wait);
  c_sums_full :
  cover property (sums_full);
  c_high_first_owed :
  cover property (met_owed && beat_take && tile == held_tile);

endmodule

bind jnp_acc_spec jnp_acc_spec_cover u_spec_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .drop_valid  (drop_valid),
    .group_drop  (drop != '0),
    .tile_dropped(tile_dropped),
    .bias_wait   (bias_wait),
    .sums_full   (sums_owed == SUM_PTR_W'(SUM_TILES - 1)),
    .owed_wait   (tile.high_first && sums_owed != '0 && !sums_complete[sums_read]),
    .beat_take   (beat_take),
    .tile        (tile)
);

// Corrections, double-bit errors and scrubbing in the scratchpad.
module jnp_spad_cover (
    input logic clk,
    input logic rst_n,
    input logic corrected,
    input logic detected,
    input logic scrubbed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_spad_corrected :
  cover property (corrected);
  c_spad_ded :
  cover property (detected);
  c_spad_scrub :
  cover property (scrubbed);

endmodule

bind jnp_spad jnp_spad_cover u_spad_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .corrected(stats.spad_ce != '0),
    .detected (err.valid),
    .scrubbed (scrub_grant != '0)
);
