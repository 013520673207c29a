// Register file, AXI4-Lite window and interrupt of Jujube-NPU.
module jnp_regs
  import jnp_pkg::*;
#(
    parameter logic [7:0] INSTANCE_ID = 8'd0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SUBORDINATE
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,

    // SOC SIGNALS
    output logic irq,
    output logic fault,

    // UNITS
    jnp_job_if.regs   job,
    jnp_csr_if.regs   csr,
    jnp_stats_if.regs stats,
    jnp_err_if.dst    err_dma,
    jnp_err_if.dst    err_spad,
    jnp_err_if.dst    err_acc
);

  // REGISTER WORD INDICES
  localparam int REG_INDEX_W = AXIL_ADDR_W - 2;
  typedef logic [REG_INDEX_W-1:0] reg_index_t;

  localparam reg_index_t REG_ID = 10'h000;
  localparam reg_index_t REG_STATUS = 10'h001;
  localparam reg_index_t REG_ABORT = 10'h002;
  localparam reg_index_t REG_RING_BASE_LO = 10'h004;
  localparam reg_index_t REG_RING_BASE_HI = 10'h005;
  localparam reg_index_t REG_RING_SIZE = 10'h006;
  localparam reg_index_t REG_RING_HEAD = 10'h007;
  localparam reg_index_t REG_RING_TAIL = 10'h008;
  localparam reg_index_t REG_ERR_CODE = 10'h00C;
  localparam reg_index_t REG_ERR_ADDR_LO = 10'h00D;
  localparam reg_index_t REG_ERR_ADDR_HI = 10'h00E;
  localparam reg_index_t REG_FAULT_STATUS = 10'h010;
  localparam reg_index_t REG_IRQ_STATUS = 10'h011;
  localparam reg_index_t REG_IRQ_ENABLE = 10'h012;
  localparam reg_index_t REG_SPAD_CE_COUNT = 10'h014;
  localparam reg_index_t REG_ACC_CE_COUNT = 10'h015;
  localparam reg_index_t REG_JOB_CYCLES_LO = 10'h018;
  localparam reg_index_t REG_JOB_CYCLES_HI = 10'h019;
  localparam reg_index_t REG_SKIP_ACT_LO = 10'h01A;
  localparam reg_index_t REG_SKIP_ACT_HI = 10'h01B;
  localparam reg_index_t REG_SKIP_WGT_LO = 10'h01C;
  localparam reg_index_t REG_SKIP_WGT_HI = 10'h01D;
  localparam reg_index_t REG_TILES_MODE_A = 10'h01E;
  localparam reg_index_t REG_TILES_MODE_W = 10'h01F;
  localparam reg_index_t REG_TILES_MERGED = 10'h020;
  localparam reg_index_t REG_TILES_HIGH_FIRST = 10'h021;
  localparam reg_index_t REG_GROUPS_DROPPED = 10'h022;
  localparam reg_index_t REG_WATCHDOG = 10'h028;
  localparam reg_index_t REG_SCRUB_CONTROL = 10'h029;
  localparam reg_index_t REG_SCRUB_INTERVAL = 10'h02A;
  localparam reg_index_t REG_MONITOR_MARGIN = 10'h02C;
  localparam reg_index_t REG_MONITOR_THRESHOLD = 10'h02D;
  localparam reg_index_t REG_MONITOR_ZEROS_ACT = 10'h030;
  localparam reg_index_t REG_MONITOR_ZEROS_WGT = 10'h031;
  localparam reg_index_t REG_MONITOR_ESTIMATE_A = 10'h032;
  localparam reg_index_t REG_MONITOR_ESTIMATE_W = 10'h033;
  localparam reg_index_t REG_MONITOR_SUPER_TILE = 10'h034;

  // IRQ_STATUS bits
  localparam int IRQ_DONE = 0;
  localparam int IRQ_FAILED = 1;
  localparam int IRQ_FAULT = 2;
  localparam int IRQ_DOORBELL_IGNORED = 3;
  localparam int IRQ_BITS = 4;

  // reset values of the settings
  localparam logic [15:0] SCRUB_INTERVAL_RESET = 16'd256;
  localparam logic [7:0] MONITOR_MARGIN_RESET = 8'd8;
  localparam logic [15:0] MONITOR_THRESHOLD_RESET = 16'd64;

  function automatic logic mapped(input reg_index_t index);
    case (index)
      REG_ID, REG_STATUS, REG_ABORT, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE,
      REG_RING_HEAD, REG_RING_TAIL, REG_ERR_CODE, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI,
      REG_FAULT_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SPAD_CE_COUNT, REG_ACC_CE_COUNT,
      REG_JOB_CYCLES_LO, REG_JOB_CYCLES_HI, REG_SKIP_ACT_LO, REG_SKIP_ACT_HI, REG_SKIP_WGT_LO,
      REG_SKIP_WGT_HI, REG_TILES_MODE_A, REG_TILES_MODE_W, REG_TILES_MERGED,
      REG_TILES_HIGH_FIRST, REG_GROUPS_DROPPED, REG_WATCHDOG, REG_SCRUB_CONTROL,
      REG_SCRUB_INTERVAL, REG_MONITOR_MARGIN, REG_MONITOR_THRESHOLD, REG_MONITOR_ZEROS_ACT,
      REG_MONITOR_ZEROS_WGT, REG_MONITOR_ESTIMATE_A, REG_MONITOR_ESTIMATE_W,
      REG_MONITOR_SUPER_TILE:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  endfunction

  // Protection bits and the byte offset are ignored
  logic unused_axil_bits;
  assign unused_axil_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // WRITE CHANNELS
  logic              aw_full_q;
  reg_index_t        aw_index_q;
  logic              w_full_q;
  logic       [31:0] w_data_q;
  logic       [ 3:0] w_strb_q;
  logic              b_valid_q;
  logic       [ 1:0] b_resp_q;
  logic              write_fire;
  logic       [31:0] write_mask;

  // Readies and valids are gated by rst_n, so nothing moves in reset and an access offered
  // during reset is taken in the first cycle after it.
  assign s_axil_awready = rst_n & ~aw_full_q & ~b_valid_q;
  assign s_axil_wready = rst_n & ~w_full_q & ~b_valid_q;
  assign s_axil_bvalid = rst_n & b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign write_fire = aw_full_q & w_full_q;
  assign write_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q  <= 1'b0;
      aw_index_q <= '0;
      w_full_q   <= 1'b0;
      w_data_q   <= '0;
      w_strb_q   <= '0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= AXI_RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q  <= 1'b1;
        aw_index_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end
      if (write_fire) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= mapped(aw_index_q) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // WRITE DECODE
  logic [31:0] write_keep;
  logic [31:0] write_bits;

  assign write_keep = ~write_mask;
  assign write_bits = w_data_q & write_mask;

  logic write_tail;
  logic write_abort;
  logic [15:0] tail_written;

  assign write_tail  = write_fire && aw_index_q == REG_RING_TAIL;
  assign write_abort = write_fire && aw_index_q == REG_ABORT && w_strb_q[0] && w_data_q[0];

  // JOB STATE
  job_state_e state_q;
  logic busy;
  logic job_end;
  logic job_start;
  logic doorbell_ignored;
  logic aborting_q;
  logic late_abort;
  logic job_failed;
  logic start_q;
  logic abort_q;

  logic [31:8] ring_base_lo_q;
  logic [7:0] ring_base_hi_q;
  logic [15:0] ring_size_q;
  logic [15:0] ring_head_q;
  logic [15:0] ring_tail_q;

  logic [3:0] err_code_q;
  logic [7:0] err_sub_q;
  logic [15:0] err_later_q;
  logic [AXI_ADDR_W-1:0] err_addr_q;

  // An abort written in the two cycles before the job's last one reaches the command processor
  // after it has decided the job succeeded, so the job ends ABORTED here. Only an abort in the last
  // cycle is ignored.
  assign busy = state_q == JOB_BUSY;
  assign job_end = busy & job.done;
  assign late_abort = aborting_q & ~job.failed;
  assign job_failed = job.failed | late_abort;
  assign tail_written = (ring_tail_q & write_keep[15:0]) | write_bits[15:0];
  assign job_start = write_tail & ~busy & (tail_written != ring_head_q) &
      (tail_written < ring_size_q);
  assign doorbell_ignored = write_tail & ~job_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= JOB_IDLE;
      aborting_q <= 1'b0;
      start_q <= 1'b0;
      abort_q <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= '0;
      ring_head_q <= '0;
      ring_tail_q <= '0;
      err_code_q <= '0;
      err_sub_q <= '0;
      err_later_q <= '0;
      err_addr_q <= '0;
    end else begin
      start_q <= job_start;
      abort_q <= write_abort & busy & ~job.done;

      // ring registers
      if (write_fire && aw_index_q == REG_RING_BASE_LO) begin
        ring_base_lo_q <= (ring_base_lo_q & write_keep[31:8]) | write_bits[31:8];
      end
      if (write_fire && aw_index_q == REG_RING_BASE_HI) begin
        ring_base_hi_q <= (ring_base_hi_q & write_keep[7:0]) | write_bits[7:0];
      end
      if (write_fire && aw_index_q == REG_RING_SIZE) begin
        ring_size_q <= (ring_size_q & write_keep[15:0]) | write_bits[15:0];
      end
      if (write_tail && !busy) begin
        ring_tail_q <= tail_written;
      end

      // job start and end
      if (job_start) begin
        state_q <= JOB_BUSY;
        aborting_q <= 1'b0;
        err_code_q <= '0;
        err_sub_q <= '0;
        err_later_q <= '0;
        err_addr_q <= '0;
      end else if (job_end) begin
        state_q <= job_failed ? JOB_FAILED : JOB_DONE;
        aborting_q <= 1'b0;
        ring_head_q <= late_abort ? ring_tail_q : job.new_head;
        if (job.failed) begin
          err_code_q  <= job.err_code;
          err_sub_q   <= job.err_sub;
          err_later_q <= job.err_later;
          err_addr_q  <= job.err_addr;
        end else if (late_abort) begin
          err_code_q <= ERR_ABORTED;
          err_addr_q <= job.err_addr;
        end
      end else if (write_abort && busy) begin
        aborting_q <= 1'b1;
      end
    end
  end

  assign job.start = start_q;
  assign job.abort = abort_q;
  assign job.ring_base = {ring_base_hi_q, ring_base_lo_q, 8'h0};
  assign job.ring_size = ring_size_q;
  assign job.ring_head = ring_head_q;
  assign job.ring_tail = ring_tail_q;

  // FAULT AND INTERRUPT
  logic [FAULT_CLASSES-1:0] fault_set;
  logic [FAULT_CLASSES-1:0] fault_status_q;
  logic [FAULT_CLASSES-1:0] fault_status_d;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_status_d;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [IRQ_BITS-1:0] irq_enable_d;
  logic irq_q;
  logic fault_q;

  function automatic logic [FAULT_CLASSES-1:0] fault_class(input logic valid,
                                                           input err_code_e code);
    fault_class = '0;
    fault_class[FAULT_SPAD_DED] = valid && code == ERR_SPAD_DED;
    fault_class[FAULT_ACC_DED] = valid && code == ERR_ACC_DED;
    fault_class[FAULT_RESIDUE] = valid && code == ERR_RESIDUE;
  endfunction

  logic [FAULT_CLASSES-1:0] fault_dma;
  logic [FAULT_CLASSES-1:0] fault_spad;
  logic [FAULT_CLASSES-1:0] fault_acc;

  assign fault_dma = fault_class(err_dma.valid, err_dma.code);
  assign fault_spad = fault_class(err_spad.valid, err_spad.code);
  assign fault_acc = fault_class(err_acc.valid, err_acc.code);
  assign fault_set = fault_dma | fault_spad | fault_acc;

  assign irq_set[IRQ_DONE] = job_end & ~job_failed;
  assign irq_set[IRQ_FAILED] = job_end & job_failed;
  assign irq_set[IRQ_FAULT] = |fault_set;
  assign irq_set[IRQ_DOORBELL_IGNORED] = doorbell_ignored;

  // Hardware sets win over a W1C write in the same cycle.
  always_comb begin
    fault_status_d = fault_status_q;
    irq_status_d   = irq_status_q;
    irq_enable_d   = irq_enable_q;
    if (write_fire && aw_index_q == REG_FAULT_STATUS) begin
      fault_status_d = fault_status_q & ~write_bits[FAULT_CLASSES-1:0];
    end
    if (write_fire && aw_index_q == REG_IRQ_STATUS) begin
      irq_status_d = irq_status_q & ~write_bits[IRQ_BITS-1:0];
    end
    if (write_fire && aw_index_q == REG_IRQ_ENABLE) begin
      irq_enable_d = (irq_enable_q & write_keep[IRQ_BITS-1:0]) | write_bits[IRQ_BITS-1:0];
    end
    fault_status_d = fault_status_d | fault_set;
    irq_status_d   = irq_status_d | irq_set;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_status_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      fault_status_q <= fault_status_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
      fault_q <= |fault_status_d;
    end
  end

  assign irq   = irq_q;
  assign fault = fault_q;

  // SETTINGS
  logic [31:0] watchdog_q;
  logic scrub_en_q;
  logic [15:0] scrub_interval_q;
  logic [7:0] monitor_margin_q;
  logic [15:0] monitor_threshold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_q <= '0;
      scrub_en_q <= 1'b1;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      monitor_margin_q <= MONITOR_MARGIN_RESET;
      monitor_threshold_q <= MONITOR_THRESHOLD_RESET;
    end else if (write_fire) begin
      case (aw_index_q)
        REG_WATCHDOG: watchdog_q <= (watchdog_q & write_keep) | write_bits;
        REG_SCRUB_CONTROL: scrub_en_q <= (scrub_en_q & write_keep[0]) | write_bits[0];
        REG_SCRUB_INTERVAL: begin
          scrub_interval_q <= (scrub_interval_q & write_keep[15:0]) | write_bits[15:0];
        end
        REG_MONITOR_MARGIN: begin
          monitor_margin_q <= (monitor_margin_q & write_keep[7:0]) | write_bits[7:0];
        end
        REG_MONITOR_THRESHOLD: begin
          monitor_threshold_q <= (monitor_threshold_q & write_keep[15:0]) | write_bits[15:0];
        end
        default: ;
      endcase
    end
  end

  assign csr.watchdog_limit = watchdog_q;
  assign csr.scrub_en = scrub_en_q;
  assign csr.scrub_interval = scrub_interval_q;
  assign csr.monitor_margin = monitor_margin_q;
  assign csr.monitor_threshold = monitor_threshold_q;

  // EVENT COUNTS
  // Counts are registered at the boundary, so a counter follows its port one cycle later.
  logic [4:0] spad_ce_in_q;
  logic [3:0] acc_ce_in_q;
  logic [15:0] skip_act_in_q;
  logic [15:0] skip_wgt_in_q;
  logic tile_mode_a_in_q;
  logic tile_mode_w_in_q;
  logic tile_merged_in_q;
  logic tile_high_first_in_q;
  logic [6:0] groups_dropped_in_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spad_ce_in_q <= '0;
      acc_ce_in_q <= '0;
      skip_act_in_q <= '0;
      skip_wgt_in_q <= '0;
      tile_mode_a_in_q <= 1'b0;
      tile_mode_w_in_q <= 1'b0;
      tile_merged_in_q <= 1'b0;
      tile_high_first_in_q <= 1'b0;
      groups_dropped_in_q <= '0;
    end else begin
      spad_ce_in_q <= stats.spad_ce;
      acc_ce_in_q <= stats.acc_ce;
      skip_act_in_q <= stats.skip_act;
      skip_wgt_in_q <= stats.skip_wgt;
      tile_mode_a_in_q <= stats.tile_mode_a;
      tile_mode_w_in_q <= stats.tile_mode_w;
      tile_merged_in_q <= stats.tile_merged;
      tile_high_first_in_q <= stats.tile_high_first;
      groups_dropped_in_q <= stats.groups_dropped;
    end
  end

  function automatic logic [31:0] add_saturating(input logic [31:0] count,
                                                 input logic [4:0] increment);
    logic [32:0] sum;
    sum = {1'b0, count} + {28'h0, increment};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  logic [31:0] spad_ce_count_q;
  logic [31:0] acc_ce_count_q;
  logic [63:0] job_cycles_q;
  logic        job_cycles_low_full_q;  // low word all ones
  logic [31:0] skip_act_low_q;
  logic [31:0] skip_act_high_q;
  logic        skip_act_carry_q;
  logic [31:0] skip_act_high;
  logic [31:0] skip_wgt_low_q;
  logic [31:0] skip_wgt_high_q;
  logic        skip_wgt_carry_q;
  logic [31:0] skip_wgt_high;
  logic [31:0] tiles_mode_a_q;
  logic [31:0] tiles_mode_w_q;
  logic [31:0] tiles_merged_q;
  logic [31:0] tiles_high_first_q;
  logic [31:0] groups_dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spad_ce_count_q <= '0;
      acc_ce_count_q  <= '0;
    end else begin
      if (write_fire && aw_index_q == REG_SPAD_CE_COUNT) begin
        spad_ce_count_q <= {27'h0, spad_ce_in_q};
      end else begin
        spad_ce_count_q <= add_saturating(spad_ce_count_q, spad_ce_in_q);
      end
      if (write_fire && aw_index_q == REG_ACC_CE_COUNT) begin
        acc_ce_count_q <= {28'h0, acc_ce_in_q};
      end else begin
        acc_ce_count_q <= add_saturating(acc_ce_count_q, {1'b0, acc_ce_in_q});
      end
    end
  end

  // The skip counters keep the carry out of the low word in a register and add it to the high
  // word a cycle later, so the count is {high + carry, low}. A low-word read captures that sum.
  assign skip_act_high = skip_act_high_q + 32'(skip_act_carry_q);
  assign skip_wgt_high = skip_wgt_high_q + 32'(skip_wgt_carry_q);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      job_cycles_q <= '0;
      job_cycles_low_full_q <= 1'b0;
      skip_act_low_q <= '0;
      skip_act_high_q <= '0;
      skip_act_carry_q <= 1'b0;
      skip_wgt_low_q <= '0;
      skip_wgt_high_q <= '0;
      skip_wgt_carry_q <= 1'b0;
      tiles_mode_a_q <= '0;
      tiles_mode_w_q <= '0;
      tiles_merged_q <= '0;
      tiles_high_first_q <= '0;
      groups_dropped_q <= '0;
    end else begin
      // The carry into the high word comes from a flag registered one count ahead, because
      // synthesis turns an increment by busy into a 64-bit ripple chain.
      if (busy) begin
        job_cycles_q[31:0] <= job_cycles_q[31:0] + 32'd1;
        job_cycles_low_full_q <= job_cycles_q[31:0] == 32'hFFFF_FFFE;
        if (job_cycles_low_full_q) job_cycles_q[63:32] <= job_cycles_q[63:32] + 32'd1;
      end
      {skip_act_carry_q, skip_act_low_q} <= {1'b0, skip_act_low_q} + {17'h0, skip_act_in_q};
      skip_act_high_q <= skip_act_high;
      {skip_wgt_carry_q, skip_wgt_low_q} <= {1'b0, skip_wgt_low_q} + {17'h0, skip_wgt_in_q};
      skip_wgt_high_q <= skip_wgt_high;
      tiles_mode_a_q <= tiles_mode_a_q + {31'h0, tile_mode_a_in_q};
      tiles_mode_w_q <= tiles_mode_w_q + {31'h0, tile_mode_w_in_q};
      tiles_merged_q <= tiles_merged_q + {31'h0, tile_merged_in_q};
      tiles_high_first_q <= tiles_high_first_q + {31'h0, tile_high_first_in_q};
      groups_dropped_q <= groups_dropped_q + {25'h0, groups_dropped_in_q};
    end
  end

  // LAST SUPER-TILE OF THE MONITOR
  logic        monitor_valid_q;
  logic [15:0] monitor_super_tile_q;
  logic [31:0] monitor_zeros_act_q;
  logic [31:0] monitor_zeros_wgt_q;
  logic [31:0] monitor_estimate_a_q;
  logic [31:0] monitor_estimate_w_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      monitor_valid_q <= 1'b0;
      monitor_super_tile_q <= '0;
      monitor_zeros_act_q <= '0;
      monitor_zeros_wgt_q <= '0;
      monitor_estimate_a_q <= '0;
      monitor_estimate_w_q <= '0;
    end else if (stats.monitor_report) begin
      monitor_valid_q <= 1'b1;
      monitor_super_tile_q <= stats.monitor_super_tile;
      monitor_zeros_act_q <= stats.monitor_zeros_act;
      monitor_zeros_wgt_q <= stats.monitor_zeros_wgt;
      monitor_estimate_a_q <= stats.monitor_estimate_a;
      monitor_estimate_w_q <= stats.monitor_estimate_w;
    end
  end

  // READ CHANNELS
  reg_index_t ar_index;
  logic read_fire;
  logic [31:0] read_data;
  logic r_valid_q;
  logic [31:0] r_data_q;
  logic [1:0] r_resp_q;
  logic [31:0] job_cycles_hi_cap_q;
  logic [31:0] skip_act_hi_cap_q;
  logic [31:0] skip_wgt_hi_cap_q;

  assign ar_index = s_axil_araddr[AXIL_ADDR_W-1:2];
  assign s_axil_arready = rst_n & ~r_valid_q;
  assign read_fire = s_axil_arvalid & s_axil_arready;
  assign s_axil_rvalid = rst_n & r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  always_comb begin
    read_data = '0;
    case (ar_index)
      REG_ID: read_data = {VERSION, 8'h0, INSTANCE_ID};
      REG_STATUS: read_data = {28'h0, aborting_q, csr.spad_init_done, state_q};
      REG_RING_BASE_LO: read_data = {ring_base_lo_q, 8'h0};
      REG_RING_BASE_HI: read_data = {24'h0, ring_base_hi_q};
      REG_RING_SIZE: read_data = {16'h0, ring_size_q};
      REG_RING_HEAD: read_data = {16'h0, ring_head_q};
      REG_RING_TAIL: read_data = {16'h0, ring_tail_q};
      REG_ERR_CODE: read_data = {err_later_q, err_sub_q, 4'h0, err_code_q};
      REG_ERR_ADDR_LO: read_data = err_addr_q[31:0];
      REG_ERR_ADDR_HI: read_data = {24'h0, err_addr_q[AXI_ADDR_W-1:32]};
      REG_FAULT_STATUS: read_data = {29'h0, fault_status_q};
      REG_IRQ_STATUS: read_data = {28'h0, irq_status_q};
      REG_IRQ_ENABLE: read_data = {28'h0, irq_enable_q};
      REG_SPAD_CE_COUNT: read_data = spad_ce_count_q;
      REG_ACC_CE_COUNT: read_data = acc_ce_count_q;
      REG_JOB_CYCLES_LO: read_data = job_cycles_q[31:0];
      REG_JOB_CYCLES_HI: read_data = job_cycles_hi_cap_q;
      REG_SKIP_ACT_LO: read_data = skip_act_low_q;
      REG_SKIP_ACT_HI: read_data = skip_act_hi_cap_q;
      REG_SKIP_WGT_LO: read_data = skip_wgt_low_q;
      REG_SKIP_WGT_HI: read_data = skip_wgt_hi_cap_q;
      REG_TILES_MODE_A: read_data = tiles_mode_a_q;
      REG_TILES_MODE_W: read_data = tiles_mode_w_q;
      REG_TILES_MERGED: read_data = tiles_merged_q;
      REG_TILES_HIGH_FIRST: read_data = tiles_high_first_q;
      REG_GROUPS_DROPPED: read_data = groups_dropped_q;
      REG_WATCHDOG: read_data = watchdog_q;
      REG_SCRUB_CONTROL: read_data = {31'h0, scrub_en_q};
      REG_SCRUB_INTERVAL: read_data = {16'h0, scrub_interval_q};
      REG_MONITOR_MARGIN: read_data = {24'h0, monitor_margin_q};
      REG_MONITOR_THRESHOLD: read_data = {16'h0, monitor_threshold_q};
      REG_MONITOR_ZEROS_ACT: read_data = monitor_zeros_act_q;
      REG_MONITOR_ZEROS_WGT: read_data = monitor_zeros_wgt_q;
      REG_MONITOR_ESTIMATE_A: read_data = monitor_estimate_a_q;
      REG_MONITOR_ESTIMATE_W: read_data = monitor_estimate_w_q;
      REG_MONITOR_SUPER_TILE: read_data = {15'h0, monitor_valid_q, monitor_super_tile_q};
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= AXI_RESP_OKAY;
      job_cycles_hi_cap_q <= '0;
      skip_act_hi_cap_q <= '0;
      skip_wgt_hi_cap_q <= '0;
    end else begin
      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
        r_resp_q  <= mapped(ar_index) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
        case (ar_index)
          REG_JOB_CYCLES_LO: job_cycles_hi_cap_q <= job_cycles_q[63:32];
          REG_SKIP_ACT_LO: skip_act_hi_cap_q <= skip_act_high;
          REG_SKIP_WGT_LO: skip_wgt_hi_cap_q <= skip_wgt_high;
          default: ;
        endcase
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

endmodule
