// Assertions on the command processor.
module jnp_cmd_sva
  import jnp_pkg::*;
#(
    parameter int FETCH_SLOTS = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         job_start,
    input logic                         job_busy,
    input logic                         job_done,
    input logic                         job_failed,
    input logic                         desc_valid,
    input logic                         desc_ready,
    input logic        [AXI_ADDR_W-1:0] desc_addr,
    input logic                         desc_beat_valid,
    input logic                         desc_beat_last,
    input logic                         xfer_valid,
    input logic                         xfer_ready,
    input xfer_t                        xfer,
    input logic        [           3:0] xfer_tag,
    input logic                         dma_flush,
    input logic                         ctl_start,
    input layer_t                       ctl_cfg,
    input logic                         ctl_done,
    input logic                         ctl_flush,
    input logic                         all_idle,
    input logic                         reported,
    input logic                         fetch_quiet,
    input int unsigned                  fetch_slots,
    input logic                         watchdog_run,
    input logic                         watchdog_stop,
    input logic                         layer_finished,
    input logic        [          31:0] watchdog_count,
    input logic        [          31:0] watchdog_limit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic computing_q;
  logic [3:0] beats_q;
  logic [1:0] flush_held_q;  // flush cycles before this one, saturating at 3

  always_ff @(posedge clk) begin
    if (!rst_n || ctl_flush) computing_q <= 1'b0;
    else if (ctl_start) computing_q <= 1'b1;
    else if (ctl_done) computing_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) beats_q <= '0;
    else if (desc_beat_valid) beats_q <= desc_beat_last ? 4'd0 : beats_q + 4'd1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !dma_flush) flush_held_q <= '0;
    else if (flush_held_q != 2'd3) flush_held_q <= flush_held_q + 2'd1;
  end

  // REQUEST HANDSHAKES
  // A request may be withdrawn only in the cycle flush rises.
  a_desc_held :
  assert property (desc_valid && !desc_ready |=> desc_valid || dma_flush)
  else begin
    jnp_sva_pkg::failures++;
    $error("descriptor request withdrawn before ready");
  end
  a_desc_stable :
  assert property (desc_valid && !desc_ready ##1 desc_valid |-> $stable(desc_addr))
  else begin
    jnp_sva_pkg::failures++;
    $error("descriptor address changed while waiting");
  end
  a_desc_aligned :
  assert property (desc_valid |-> desc_addr[7:0] == 8'h0)
  else begin
    jnp_sva_pkg::failures++;
    $error("descriptor address not 256-byte aligned");
  end
  a_xfer_held :
  assert property (xfer_valid && !xfer_ready |=> xfer_valid || dma_flush)
  else begin
    jnp_sva_pkg::failures++;
    $error("transfer withdrawn before ready");
  end
  a_xfer_stable :
  assert property (xfer_valid && !xfer_ready ##1 xfer_valid |-> $stable(xfer) && $stable(xfer_tag))
  else begin
    jnp_sva_pkg::failures++;
    $error("transfer changed while waiting");
  end
  a_xfer_sized :
  assert property (xfer_valid |-> xfer.size0 != '0 && xfer.count1 != '0 &&
                                 xfer.count2 != '0 && xfer.count3 != '0)
  else begin
    jnp_sva_pkg::failures++;
    $error("transfer with a zero size or count");
  end
  a_desc_beats :
  assert property (desc_beat_valid && desc_beat_last |-> beats_q == 4'(DESC_BEATS - 1))
  else begin
    jnp_sva_pkg::failures++;
    $error("last descriptor beat is not the eighth");
  end

  // FLUSH
  a_quiet_in_flush :
  assert property (dma_flush |-> !desc_valid && !xfer_valid && !ctl_start)
  else begin
    jnp_sva_pkg::failures++;
    $error("request or compute start during flush");
  end
  a_flush_same :
  assert property (dma_flush == ctl_flush)
  else begin
    jnp_sva_pkg::failures++;
    $error("flush differs between DMA and compute");
  end
  a_flush_hold :
  assert property ($rose(dma_flush) |=> dma_flush [* 3])
  else begin
    jnp_sva_pkg::failures++;
    $error("flush held for less than four cycles");
  end
  a_flush_until_idle :
  assert property ($fell(dma_flush) |-> $past(all_idle))
  else begin
    jnp_sva_pkg::failures++;
    $error("flush dropped before every unit was idle");
  end
  a_flush_after_report :
  assert property (reported |=> dma_flush || job_done && job_failed)
  else begin
    jnp_sva_pkg::failures++;
    $error("no flush in the cycle after an error or abort");
  end
  a_fail_after_idle :
  assert property (dma_flush && flush_held_q == 2'd3 && all_idle |=> job_done && job_failed)
  else begin
    jnp_sva_pkg::failures++;
    $error("job not failed in the cycle after every unit was idle");
  end
  a_flush_in_job :
  assert property (dma_flush |-> job_busy)
  else begin
    jnp_sva_pkg::failures++;
    $error("flush outside a job");
  end
  a_failed_after_flush :
  assert property (job_done && job_failed |-> $past(dma_flush))
  else begin
    jnp_sva_pkg::failures++;
    $error("failed job without flush");
  end
  a_flush_then_done :
  assert property ($fell(dma_flush) |-> job_done && job_failed)
  else begin
    jnp_sva_pkg::failures++;
    $error("flush dropped without the end of the job");
  end

  // COMPUTE
  a_start_pulse :
  assert property (ctl_start |=> !ctl_start)
  else begin
    jnp_sva_pkg::failures++;
    $error("compute start longer than a cycle");
  end
  a_one_layer :
  assert property (ctl_start |-> !computing_q)
  else begin
    jnp_sva_pkg::failures++;
    $error("compute started before the previous layer finished");
  end
  a_cfg_stable :
  assert property (computing_q && !ctl_start |-> $stable(ctl_cfg))
  else begin
    jnp_sva_pkg::failures++;
    $error("layer configuration changed during compute");
  end

  // JOB
  a_start_idle :
  assert property (job_start |-> !job_busy)
  else begin
    jnp_sva_pkg::failures++;
    $error("job started while busy");
  end
  a_busy_after_start :
  assert property (job_start |=> job_busy)
  else begin
    jnp_sva_pkg::failures++;
    $error("busy low after start");
  end
  a_busy_until_done :
  assert property (job_busy && !job_done |=> job_busy)
  else begin
    jnp_sva_pkg::failures++;
    $error("busy dropped before done");
  end
  a_done_pulse :
  assert property (job_done |-> job_busy ##1 !job_busy && !job_done)
  else begin
    jnp_sva_pkg::failures++;
    $error("done outside busy or longer than a cycle");
  end
  a_idle_quiet :
  assert property (!job_busy |-> !desc_valid && !xfer_valid && !ctl_start && !dma_flush)
  else begin
    jnp_sva_pkg::failures++;
    $error("request, compute start or flush while idle");
  end

  // FETCH AHEAD
  a_fetch_slots :
  assert property (fetch_slots <= FETCH_SLOTS)
  else begin
    jnp_sva_pkg::failures++;
    $error("more descriptors fetched ahead than the buffer holds");
  end
  a_success_quiet :
  assert property (job_done && !job_failed |-> fetch_quiet)
  else begin
    jnp_sva_pkg::failures++;
    $error("job succeeded with a descriptor fetch in flight");
  end

  // WATCHDOG
  // A limit at or below the count stops the job in the next cycle, also when it was just written.
  a_watchdog_expires :
  assert property (watchdog_run && !watchdog_stop && !job_start && !layer_finished &&
                   watchdog_limit != '0 && watchdog_count >= watchdog_limit |=> watchdog_stop)
  else begin
    jnp_sva_pkg::failures++;
    $error("watchdog count %0d past the limit %0d without an expiry", $past(watchdog_count),
           $past(watchdog_limit));
  end

  c_flush :
  cover property ($fell(dma_flush));
  c_success :
  cover property (job_done && !job_failed);

endmodule

bind jnp_cmd jnp_cmd_sva u_cmd_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job.start),
    .job_busy       (job.busy),
    .job_done       (job.done),
    .job_failed     (job.failed),
    .desc_valid     (dma.desc_valid),
    .desc_ready     (dma.desc_ready),
    .desc_addr      (dma.desc_addr),
    .desc_beat_valid(dma.desc_beat_valid),
    .desc_beat_last (dma.desc_beat_last),
    .xfer_valid     (dma.xfer_valid),
    .xfer_ready     (dma.xfer_ready),
    .xfer           (dma.xfer),
    .xfer_tag       (dma.xfer_tag),
    .dma_flush      (dma.flush),
    .ctl_start      (ctl.start),
    .ctl_cfg        (ctl.cfg),
    .ctl_done       (ctl.done),
    .ctl_flush      (ctl.flush),
    .all_idle       (all_idle),
    .reported       (error_now && active),
    .fetch_quiet    (fetch_quiet),
    .fetch_slots    (int'(u_fetch.slots_used_q)),
    .watchdog_run   (state_q == JOB_STEP_RUN),
    .watchdog_stop  (stop),
    .layer_finished (layer_finished),
    .watchdog_count (watchdog_count_q),
    .watchdog_limit (csr.watchdog_limit)
);

// The pooling buffer rule of validation, recomputed without a width limit.
module jnp_cmd_check_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        area_step,       // the rule is decided this cycle
    input logic        pooled,
    input logic [ 1:0] pool_size,
    input logic [ 1:0] pool_stride,
    input logic [17:0] pool_area,
    input logic        pool_area_big,
    input logic        bad_pool_buffer
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic bit too_big(input logic [1:0] size, input logic [1:0] stride,
                                 input logic [17:0] area, input logic big);
    int slots;
    if (stride == 2'd2) slots = size == 2'd3 ? 5 : 4;
    else slots = size == 2'd3 ? 10 : 9;
    return big || longint'(slots) * longint'(area) > 640;
  endfunction

  pool_buffer_rule_a :
  assert property (area_step |=> bad_pool_buffer == ($past(
      pooled
  ) && too_big(
      $past(pool_size), $past(pool_stride), $past(pool_area), $past(pool_area_big)
  )))
  else begin
    jnp_sva_pkg::failures++;
    $error("pooling buffer rule decided against its product");
  end

endmodule

bind jnp_cmd_check jnp_cmd_check_sva u_check_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .area_step      (active_q && step_q == 5'd2),
    .pooled         (layer.pool_mode != POOL_NONE),
    .pool_size      (layer.pool_size),
    .pool_stride    (layer.pool_stride),
    .pool_area      (pool_area_q),
    .pool_area_big  (pool_area_big_q),
    .bad_pool_buffer(bad_pool_buffer_q)
);
