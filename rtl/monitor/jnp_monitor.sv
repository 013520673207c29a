// Sparsity monitor: zero-slice counts and cycle estimates per super-tile, and the mode choice.
module jnp_monitor
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          jnp_ctl_if.monitor    ctl,
          jnp_csr_if.monitor    csr,
          jnp_slice_if.mon      row_mon,
          jnp_slice_if.mon      word_mon,
          jnp_choice_if.monitor choice
);

  localparam int COUNT_W = 32;
  localparam int EST_W = 32;
  localparam int DEN_W = 16;  // divisor width after normalization
  localparam int FRACTION_W = 8;  // density in 1/256

  typedef struct packed {
    logic [3:0]         id;
    logic [COUNT_W-1:0] words;
    logic [COUNT_W-1:0] zeros;
  } tally_t;

  logic flush;
  assign flush = ctl.flush;

  // COUNTS PER SUPER-TILE
  // Each stream closes the counts of a super-tile when its first word of the next one
  // passes. The last super-tile of a layer is never estimated, as nothing follows it.
  tally_t open_act;
  tally_t open_wgt;
  tally_t done_act;
  tally_t done_wgt;
  logic   act_seen;
  logic   wgt_seen;
  logic   act_done;
  logic   wgt_done;
  logic   act_take;
  logic   wgt_take;
  logic   estimate_start;

  assign act_take = word_mon.valid && word_mon.ready;
  assign wgt_take = row_mon.valid && row_mon.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || ctl.start) begin
      act_seen <= 1'b0;
      act_done <= 1'b0;
    end else begin
      if (act_take) begin
        act_seen <= 1'b1;
        if (act_seen && word_mon.meta.tag[7:TAG_SUPER_LSB] != open_act.id) act_done <= 1'b1;
      end
      if (estimate_start) act_done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || ctl.start) begin
      wgt_seen <= 1'b0;
      wgt_done <= 1'b0;
    end else begin
      if (wgt_take) begin
        wgt_seen <= 1'b1;
        if (wgt_seen && row_mon.meta.tag[7:TAG_SUPER_LSB] != open_wgt.id) wgt_done <= 1'b1;
      end
      if (estimate_start) wgt_done <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (act_take) begin
      if (!act_seen || word_mon.meta.tag[7:TAG_SUPER_LSB] != open_act.id) begin
        if (act_seen) done_act <= open_act;
        open_act.id <= word_mon.meta.tag[7:TAG_SUPER_LSB];
        open_act.words <= COUNT_W'(1);
        open_act.zeros <= COUNT_W'($countones(word_mon.word.zero_map));
      end else begin
        open_act.words <= open_act.words + 1'b1;
        open_act.zeros <= open_act.zeros + COUNT_W'($countones(word_mon.word.zero_map));
      end
    end
    if (wgt_take) begin
      if (!wgt_seen || row_mon.meta.tag[7:TAG_SUPER_LSB] != open_wgt.id) begin
        if (wgt_seen) done_wgt <= open_wgt;
        open_wgt.id <= row_mon.meta.tag[7:TAG_SUPER_LSB];
        open_wgt.words <= COUNT_W'(1);
        open_wgt.zeros <= COUNT_W'($countones(row_mon.word.zero_map));
      end else begin
        open_wgt.words <= open_wgt.words + 1'b1;
        open_wgt.zeros <= open_wgt.zeros + COUNT_W'($countones(row_mon.word.zero_map));
      end
    end
  end

  // LAYER FACTORS
  // Dense cycles of a super-tile are its ring rows times the activation slices per
  // element. A weight word shared by several blocks is counted once per block.
  logic [2:0] act_log2;
  logic [2:0] wgt_log2;
  logic [2:0] split_log2;
  logic [2:0] act_slices_log2;

  always_comb begin
    act_log2   = elems_log2(ctl.cfg.act_prec);
    wgt_log2   = elems_log2(ctl.cfg.wgt_prec);
    split_log2 = wgt_log2 > act_log2 ? wgt_log2 - act_log2 : '0;
    if (ctl.cfg.layer_type == LAYER_DWCONV) begin
      act_log2   = act_log2 < wgt_log2 ? act_log2 : wgt_log2;
      split_log2 = '0;
    end
    act_slices_log2 = 3'd5 - act_log2;
  end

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
  // verilator lint_off UNUSEDSIGNAL
  // The estimates wait for the mode choice, which this release holds to mode A.
  logic       [         EST_W-1:0] estimate_act;  // mode A, merged order
  logic       [         EST_W-1:0] estimate_wgt;  // mode W, merged order
  // verilator lint_on UNUSEDSIGNAL

  assign estimate_start = state == EST_IDLE && act_done && wgt_done && done_act.id == done_wgt.id;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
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
        dense <= (done_wgt.words >> split_log2) << act_slices_log2;
      end
      EST_LOAD: begin
        denominator <= (COUNT_W + 6)'(second ? done_wgt.words : done_act.words) << 5;
        numerator <= ((COUNT_W + 6)'(second ? done_wgt.words : done_act.words) << 5)
            - (COUNT_W + 6)'(second ? done_wgt.zeros : done_act.zeros);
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
    else ctl.monitor_idle <= state == EST_IDLE && !ctl.start;
  end

endmodule
