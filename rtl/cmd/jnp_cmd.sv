// Command processor of Jujube-NPU.
module jnp_cmd
  import jnp_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    jnp_job_if.cmd job,
    jnp_csr_if.cmd csr,
    jnp_dma_if.cmd dma,
    jnp_ctl_if.cmd ctl,
    jnp_err_if.dst err_dma,
    jnp_err_if.dst err_spad,
    jnp_err_if.dst err_acc
);

  localparam int FLUSH_HOLD = 3;  // cycles of flush before idle is trusted

  typedef enum logic [1:0] {
    JOB_STEP_IDLE,
    JOB_STEP_RUN,
    JOB_STEP_DRAIN,
    JOB_STEP_END
  } job_step_e;

  job_step_e state_q;
  logic active;
  logic stop;

  // FETCH
  logic check_start;
  logic [DESC_BYTES*8-1:0] desc;
  logic before_tail;
  logic check_done;
  logic check_fail;
  sub_code_e check_sub;
  logic desc_ready;
  logic desc_take;
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic [AXI_ADDR_W-1:0] head_addr;
  logic [15:0] next_index;
  logic fetch_error;
  logic [$clog2(DESC_BEATS)-1:0] fetch_extra;
  logic fetch_quiet;
  layer_t desc_layer;
  xfer_t [XFER_SLOTS-1:0] desc_xfer;
  logic [XFER_SLOTS-1:0] desc_xfer_en;

  jnp_cmd_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (job.start),
      .ring_base  (job.ring_base[AXI_ADDR_W-1:8]),
      .ring_size  (job.ring_size),
      .ring_head  (job.ring_head),
      .ring_tail  (job.ring_tail),
      .init_done  (csr.spad_init_done),
      .stop       (stop),
      .desc_valid (dma.desc_valid),
      .desc_ready (dma.desc_ready),
      .desc_addr  (dma.desc_addr),
      .beat_valid (dma.desc_beat_valid),
      .beat       (dma.desc_beat),
      .beat_last  (dma.desc_beat_last),
      .beat_error (dma.desc_beat_error),
      .check_start(check_start),
      .desc       (desc),
      .before_tail(before_tail),
      .check_done (check_done),
      .check_fail (check_fail),
      .ready      (desc_ready),
      .take       (desc_take),
      .entry_addr (entry_addr),
      .head_addr  (head_addr),
      .next_index (next_index),
      .fetch_error(fetch_error),
      .fetch_extra(fetch_extra),
      .quiet      (fetch_quiet)
  );

  // VALIDATION
  jnp_cmd_check u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (check_start),
      .cancel     (stop),
      .desc       (desc),
      .desc_addr  (entry_addr),
      .before_tail(before_tail),
      .done       (check_done),
      .fail       (check_fail),
      .sub        (check_sub),
      .layer      (desc_layer),
      .xfer       (desc_xfer),
      .xfer_en    (desc_xfer_en)
  );

  // PHASES
  logic layer_finished;
  logic job_finished;
  logic oldest_valid;
  logic [AXI_ADDR_W-1:0] oldest_addr;

  jnp_cmd_phase u_phase (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job.start),
      .stop          (stop),
      .desc_ready    (desc_ready),
      .desc_take     (desc_take),
      .desc_layer    (desc_layer),
      .desc_xfer     (desc_xfer),
      .desc_xfer_en  (desc_xfer_en),
      .xfer_valid    (dma.xfer_valid),
      .xfer_ready    (dma.xfer_ready),
      .xfer          (dma.xfer),
      .xfer_tag      (dma.xfer_tag),
      .xfer_done     (dma.xfer_done),
      .xfer_done_tag (dma.xfer_done_tag),
      .cfg           (ctl.cfg),
      .compute_start (ctl.start),
      .compute_done  (ctl.done),
      .layer_finished(layer_finished),
      .job_finished  (job_finished),
      .oldest_valid  (oldest_valid),
      .oldest_addr   (oldest_addr)
  );

  // WATCHDOG
  // WATCHDOG may be written while a layer runs. The count saturates and is compared with >=, so
  // a limit below the cycles already counted expires at once.
  logic [31:0] watchdog_count_q;
  logic watchdog_hit_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job.start || layer_finished) begin
      watchdog_count_q <= '0;
      watchdog_hit_q   <= 1'b0;
    end else if (state_q == JOB_STEP_RUN && !stop) begin
      if (watchdog_count_q != '1) watchdog_count_q <= watchdog_count_q + 32'd1;
      watchdog_hit_q <= csr.watchdog_limit != '0 && watchdog_count_q >= csr.watchdog_limit;
    end else begin
      watchdog_hit_q <= 1'b0;
    end
  end

  // ERROR SOURCES
  localparam int SOURCES = 6;

  logic [SOURCES-1:0] source_valid;
  err_code_e [SOURCES-1:0] source_code;
  logic [SOURCES-1:0][AXI_ADDR_W-1:0] source_addr;
  logic [AXI_ADDR_W-1:0] unfinished_addr;
  logic err_valid_q;
  logic abort_now;
  logic error_now;
  logic recorded;
  logic [2:0] source_count;
  logic finish_wait_q;
  logic succeed;

  // The stages still hold the previous job in the cycle a new one starts.
  assign unfinished_addr = job.start ? head_addr : oldest_valid ? oldest_addr : entry_addr;
  assign active = state_q == JOB_STEP_RUN || state_q == JOB_STEP_DRAIN ||
      (state_q == JOB_STEP_IDLE && job.start);

  assign source_valid[0] = active && err_dma.valid;
  assign source_code[0] = err_dma.code;
  assign source_addr[0] = err_dma.addr;
  assign source_valid[1] = active && err_spad.valid;
  assign source_code[1] = err_spad.code;
  assign source_addr[1] = err_spad.addr;
  assign source_valid[2] = active && err_acc.valid;
  assign source_code[2] = err_acc.code;
  assign source_addr[2] = err_acc.addr;
  assign source_valid[3] = active && check_done && check_fail && !recorded;
  assign source_code[3] = ERR_DESC_INVALID;
  assign source_addr[3] = entry_addr;
  assign source_valid[4] = active && watchdog_hit_q;
  assign source_code[4] = ERR_WATCHDOG;
  assign source_addr[4] = unfinished_addr;
  assign source_valid[5] = active && fetch_error;
  assign source_code[5] = ERR_AXI_READ;
  assign source_addr[5] = entry_addr;

  // An abort in the cycle the job succeeds is dropped, and it never counts as a later error.
  // The record of the previous job is ignored in the cycle a new one starts.
  assign recorded = err_valid_q && !job.start;
  assign succeed = (job_finished || finish_wait_q) && fetch_quiet;
  assign abort_now = active && job.abort && !succeed;
  assign error_now = |source_valid || abort_now;

  always_comb begin
    source_count = '0;
    for (int i = 0; i < SOURCES; i++) source_count = source_count + 3'(source_valid[i]);
  end

  // FIRST ERROR
  err_code_e err_code_q;
  sub_code_e err_sub_q;
  logic [AXI_ADDR_W-1:0] err_addr_q;
  logic [15:0] err_later_q;
  logic [16:0] later_sum;
  logic [2:0] later_new;
  logic [5:0] extra_sum;

  assign stop = recorded || error_now;
  assign later_new = (recorded || !(|source_valid)) ? source_count : source_count - 3'd1;
  assign extra_sum = (source_valid[0] ? 6'(err_dma.extra) : 6'd0) +
      (source_valid[1] ? 6'(err_spad.extra) : 6'd0) + (source_valid[2] ? 6'(err_acc.extra) : 6'd0) +
      (source_valid[5] ? 6'(fetch_extra) : 6'd0);
  assign later_sum = (job.start ? 17'd0 : {1'b0, err_later_q}) + 17'(later_new) + 17'(extra_sum);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
      err_sub_q   <= SUB_NONE;
      err_addr_q  <= '0;
      err_later_q <= '0;
    end else begin
      if (job.start) begin
        err_valid_q <= 1'b0;
        err_code_q  <= ERR_NONE;
        err_sub_q   <= SUB_NONE;
        err_addr_q  <= '0;
        err_later_q <= '0;
      end
      if (error_now && !recorded) begin
        err_valid_q <= 1'b1;
        err_sub_q   <= SUB_NONE;
        if (source_valid[0]) begin
          err_code_q <= source_code[0];
          err_addr_q <= source_addr[0];
        end else if (source_valid[1]) begin
          err_code_q <= source_code[1];
          err_addr_q <= source_addr[1];
        end else if (source_valid[2]) begin
          err_code_q <= source_code[2];
          err_addr_q <= source_addr[2];
        end else if (source_valid[5]) begin
          err_code_q <= source_code[5];
          err_addr_q <= source_addr[5];
        end else if (source_valid[3]) begin
          err_code_q <= source_code[3];
          err_sub_q  <= check_sub;
          err_addr_q <= source_addr[3];
        end else if (source_valid[4]) begin
          err_code_q <= source_code[4];
          err_addr_q <= source_addr[4];
        end else begin
          err_code_q <= ERR_ABORTED;
          err_addr_q <= unfinished_addr;
        end
      end else if (state_q == JOB_STEP_RUN && succeed && !recorded) begin
        err_addr_q <= unfinished_addr;  // for an abort that the register file takes too late
      end
      if (active) begin
        err_later_q <= later_sum[16] ? 16'hFFFF : later_sum[15:0];
      end
    end
  end

  // JOB STEPS
  logic [1:0] flush_count_q;
  logic flush_q;
  // The DMA engine takes a copy of the flush from a flop of its own, because behind the one flop
  // that also reaches every other unit its drain missed the clock by 110 ps. The copy is kept, so
  // that synthesis does not join the two flops again.
  (* keep *) logic dma_flush_q;
  logic done_q;
  logic failed_q;
  logic [15:0] new_head_q;
  logic [15:0] tail_q;
  logic all_idle;

  assign all_idle = ctl.seq_idle && ctl.monitor_idle && ctl.dist_idle && ctl.pe_idle &&
      ctl.acc_idle && ctl.vpu_idle && dma.idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= JOB_STEP_IDLE;
      flush_count_q <= '0;
      flush_q <= 1'b0;
      dma_flush_q <= 1'b0;
      done_q <= 1'b0;
      failed_q <= 1'b0;
      new_head_q <= '0;
      tail_q <= '0;
      finish_wait_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        JOB_STEP_IDLE: begin
          if (job.start) begin
            state_q  <= JOB_STEP_RUN;
            tail_q   <= job.ring_tail;
            failed_q <= 1'b0;
            if (error_now) begin
              state_q <= JOB_STEP_DRAIN;
              flush_q <= 1'b1;
              dma_flush_q <= 1'b1;
              flush_count_q <= '0;
            end
          end
        end

        // Fetches past the LAST entry may still be in flight when its layer finishes, and their
        // beats must land before the next job can fetch.
        JOB_STEP_RUN: begin
          if (error_now) begin
            state_q <= JOB_STEP_DRAIN;
            flush_q <= 1'b1;
            dma_flush_q <= 1'b1;
            flush_count_q <= '0;
            finish_wait_q <= 1'b0;
          end else if (succeed) begin
            state_q <= JOB_STEP_END;
            done_q <= 1'b1;
            new_head_q <= next_index;
            finish_wait_q <= 1'b0;
          end else if (job_finished) begin
            finish_wait_q <= 1'b1;
          end
        end

        // Flush is held for a few cycles before idle is believed, so that every unit has
        // seen it and dropped its idle for the work it still holds.
        JOB_STEP_DRAIN: begin
          if (flush_count_q != 2'(FLUSH_HOLD)) begin
            flush_count_q <= flush_count_q + 2'd1;
          end else if (all_idle) begin
            flush_q <= 1'b0;
            dma_flush_q <= 1'b0;
            state_q <= JOB_STEP_END;
            done_q <= 1'b1;
            failed_q <= 1'b1;
            new_head_q <= tail_q;
          end
        end

        default: state_q <= JOB_STEP_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign dma.flush = dma_flush_q;
  assign ctl.flush = flush_q;
  assign job.busy = state_q != JOB_STEP_IDLE;
  assign job.done = done_q;
  assign job.failed = failed_q;
  assign job.err_code = err_code_q;
  assign job.err_sub = err_sub_q;
  assign job.err_addr = err_addr_q;
  assign job.err_later = err_later_q;
  assign job.new_head = new_head_q;

  // The ring is 256-byte aligned, so the low byte of its base is zero.
  logic unused_ring_base_low;
  assign unused_ring_base_low = |job.ring_base[7:0];

  // RING_HEAD moves only when a job ends.

endmodule
