// Sparsity monitor: zero-slice counts and cycle estimates per super-tile, and the mode choice.
module jnp_monitor
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
  import jnp_monitor_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          jnp_ctl_if.monitor    ctl,
          jnp_csr_if.monitor    csr,
          jnp_slice_if.mon      row_mon,
          jnp_slice_if.mon      word_mon,
          jnp_choice_if.monitor choice,
          jnp_stats_if.monitor  stats
);

  localparam int EST_W = 32;
  localparam int DEN_W = 16;  // divisor width after normalization
  localparam int FRACTION_W = 8;  // density in 1/256

  logic flush;
  logic clear;

  assign flush = ctl.flush;
  assign clear = flush || ctl.start;

  // LAYER FACTORS
  // Dense cycles of a super-tile are its ring rows times the activation slices per
  // element. A weight word shared by several blocks is counted once per block.
  logic             depthwise;
  logic [      2:0] act_log2;
  logic [      2:0] wgt_log2;
  logic [      2:0] split_log2;
  logic [      2:0] act_slices_log2;
  logic [DIM_W-1:0] group;  // output channels of an array tile

  always_comb begin
    depthwise  = ctl.cfg.layer_type == LAYER_DWCONV;
    act_log2   = elems_log2(ctl.cfg.act_prec);
    wgt_log2   = elems_log2(ctl.cfg.wgt_prec);
    split_log2 = wgt_log2 > act_log2 ? wgt_log2 - act_log2 : '0;
    if (depthwise) begin
      act_log2   = act_log2 < wgt_log2 ? act_log2 : wgt_log2;
      split_log2 = '0;
    end
    act_slices_log2 = 3'd5 - act_log2;
  end

  always_ff @(posedge clk) begin
    group <= DIM_W'(1) << (depthwise ? act_log2 : wgt_log2);
  end

  // COUNTS PER SUPER-TILE
  tally_t act_head;
  tally_t wgt_head;
  logic   act_head_valid;
  logic   wgt_head_valid;
  logic   act_pop;
  logic   wgt_pop;

  jnp_monitor_tally u_act_tally (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .take      (word_mon.valid && word_mon.ready),
      .zero_map  (word_mon.word.zero_map),
      .tile_end  (word_mon.meta.last && word_mon.meta.tag[TAG_TILE_END]),
      .group     (group),
      .channels  (ctl.cfg.out_c),
      .head_valid(act_head_valid),
      .head_pop  (act_pop),
      .head      (act_head)
  );

  jnp_monitor_tally u_wgt_tally (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .take      (row_mon.valid && row_mon.ready),
      .zero_map  (row_mon.word.zero_map),
      .tile_end  (row_mon.meta.last && row_mon.meta.tag[TAG_TILE_END]),
      .group     (group),
      .channels  (ctl.cfg.out_c),
      .head_valid(wgt_head_valid),
      .head_pop  (wgt_pop),
      .head      (wgt_head)
  );

  // ESTIMATES
  // Each mode's estimate is the dense cycle count scaled by the nonzero fraction of the
  // operand it skips. One divider and one multiplier are shared, a bit a cycle.
  typedef enum logic [2:0] {
    EST_IDLE,
    EST_LOAD,
    EST_NORMALIZE,
    EST_DIVIDE,
    EST_SCALE,
    EST_STORE
  } est_state_e;

  est_state_e                      state;
  logic                            second;  // working on the weight estimate
  logic       [       COUNT_W-1:0] dense;
  logic       [       COUNT_W+5:0] numerator;
  logic       [       COUNT_W+5:0] denominator;
  logic       [DEN_W+FRACTION_W:0] remainder;
  logic       [      FRACTION_W:0] density;
  logic       [               3:0] step;
  logic       [           EST_W:0] product;
  logic       [         EST_W-1:0] estimate_act;  // mode A, merged order
  logic       [         EST_W-1:0] estimate_wgt;  // mode W, merged order
  logic                            estimate_start;
  logic                            estimate_end;

  // Both streams finish super-tiles in issue order, so their queue heads belong together.
  // They stay queued until both estimates are stored.
  logic pair_waiting;

  assign pair_waiting = act_head_valid && wgt_head_valid;
  assign estimate_start = state == EST_IDLE && pair_waiting;
  assign estimate_end = state == EST_STORE && second;
  assign act_pop = estimate_end;
  assign wgt_pop = estimate_end;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state  <= EST_IDLE;
      second <= 1'b0;
    end else begin
      case (state)
        EST_IDLE: if (estimate_start) state <= EST_LOAD;
        EST_LOAD: state <= EST_NORMALIZE;
        EST_NORMALIZE: if (denominator < (COUNT_W + 6)'(1 << DEN_W)) state <= EST_DIVIDE;
        EST_DIVIDE: if (step == '0) state <= EST_SCALE;
        EST_SCALE: if (step == 4'(FRACTION_W)) state <= EST_STORE;
        EST_STORE: begin
          second <= !second;
          state  <= second ? EST_IDLE : EST_LOAD;
        end
        default: state <= EST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      EST_IDLE: begin
        dense <= (wgt_head.words >> split_log2) << act_slices_log2;
      end
      EST_LOAD: begin
        denominator <= (COUNT_W + 6)'(second ? wgt_head.words : act_head.words) << 5;
        numerator <= ((COUNT_W + 6)'(second ? wgt_head.words : act_head.words) << 5)
            - (COUNT_W + 6)'(second ? wgt_head.zeros : act_head.zeros);
      end
      EST_NORMALIZE: begin
        if (denominator >= (COUNT_W + 6)'(1 << DEN_W)) begin
          denominator <= denominator >> 1;
          numerator   <= numerator >> 1;
        end else begin
          remainder <= (DEN_W + FRACTION_W + 1)'(numerator) << FRACTION_W;
          density <= '0;
          step <= 4'(FRACTION_W);
        end
      end
      EST_DIVIDE: begin
        density <= {
          density[FRACTION_W-1:0], remainder >= (DEN_W + FRACTION_W + 1)'(denominator) << step
        };
        if (remainder >= (DEN_W + FRACTION_W + 1)'(denominator) << step) begin
          remainder <= remainder - ((DEN_W + FRACTION_W + 1)'(denominator) << step);
        end
        step <= step - 1'b1;
        if (step == '0) begin
          product <= '0;
          step <= '0;
        end
      end
      EST_SCALE: begin
        // least significant bit first, halving as we go, so the sum never exceeds 2 x dense
        product <= (product + (density[0] ? (EST_W + 1)'(dense) : '0)) >> 1;
        density <= density >> 1;
        step <= step + 1'b1;
      end
      EST_STORE: begin
        if (second) estimate_wgt <= EST_W'(product << 1);
        else estimate_act <= EST_W'(product << 1);
      end
      default: ;
    endcase
  end

  // REPORT
  logic               report;
  logic [INDEX_W-1:0] report_index;
  logic [INDEX_W-1:0] next_index;  // super-tiles of the layer reported so far
  logic [COUNT_W-1:0] report_zeros_act;
  logic [COUNT_W-1:0] report_zeros_wgt;

  always_ff @(posedge clk) begin
    if (!rst_n) report <= 1'b0;
    else report <= estimate_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) next_index <= '0;
    else if (estimate_end) next_index <= next_index + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (estimate_end) begin
      report_index <= next_index;
      report_zeros_act <= act_head.zeros;
      report_zeros_wgt <= wgt_head.zeros;
    end
  end

  assign stats.monitor_report = report;
  assign stats.monitor_super_tile = report_index;
  assign stats.monitor_zeros_act = report_zeros_act;
  assign stats.monitor_zeros_wgt = report_zeros_wgt;
  assign stats.monitor_estimate_a = estimate_act;
  assign stats.monitor_estimate_w = estimate_wgt;

  // CHOICE
  // One choice is offered per super-tile, again after the sequencer ends the previous one.
  // Only mode A in merged order is built, so every super-tile, the first one of a layer
  // included, runs as mode A.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) choice.valid <= 1'b0;
    else if (ctl.start || choice.super_tile_end) choice.valid <= 1'b1;
    else if (choice.ready) choice.valid <= 1'b0;
  end

  assign choice.mode_w = 1'b0;
  assign choice.high_first = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) ctl.monitor_idle <= 1'b1;
    else ctl.monitor_idle <= state == EST_IDLE && !pair_waiting && !ctl.start;
  end

endmodule
