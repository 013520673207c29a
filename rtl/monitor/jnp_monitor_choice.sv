// Skip mode and slice order of the next super-tile, chosen from the estimates of the last one.
module jnp_monitor_choice
  import jnp_pkg::*;
  import jnp_monitor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic depthwise,
    input skip_mode_e skip_mode,
    input slice_order_e slice_order,
    input logic spec_en,
    input prec_e act_prec,
    input prec_e wgt_prec,
    input logic [7:0] margin,
    input logic [15:0] threshold,
    input logic report,
    input logic [COUNT_W-1:0] estimate_act,
    input logic [COUNT_W-1:0] estimate_wgt,
    input logic [COUNT_W-1:0] dense,
    input logic weights_held,  // the layer fetches mode W weights once per super-tile
    input logic [1:0] floor_shift,
    input logic [1:0] fetch_shift,
    input logic [1:0] tiles_shift,
    input logic [1:0] lead_shift,
    input logic super_tile_end,
    input logic ready,
    output logic valid,
    output logic mode_w,
    output logic high_first,
    output logic busy
);

  localparam int DIFF_W = COUNT_W + 1;
  localparam int SCALED_W = COUNT_W + 8;
  localparam int MARGIN_SHIFT = 6;  // MARGIN counts 1/64 of the merged estimate
  localparam int SCALED_LOW_W = SCALED_W / 2;
  localparam int GAIN_LOW_W = COUNT_W / 2;

  typedef enum logic [3:0] {
    DEC_IDLE,
    DEC_FLOOR,
    DEC_FIRST,
    DEC_SWITCH,
    DEC_PICK,
    DEC_GAIN,
    DEC_COMPARE,
    DEC_MODE,
    DEC_SCALE,
    DEC_SETTLE,
    DEC_LIMIT,
    DEC_ORDER
  } decide_state_e;

  // LAYER RULES
  logic mode_auto;
  logic mode_forced_w;
  logic order_auto;
  logic order_forced;
  logic waits;  // the next choice needs the report of the current super-tile

  assign mode_auto = !depthwise && skip_mode == SKIP_AUTO;
  assign mode_forced_w = !depthwise && skip_mode == SKIP_WGT;
  assign order_auto = !depthwise && slice_order == ORDER_AUTO && spec_en;
  assign order_forced = !depthwise && slice_order == ORDER_HIGH_FIRST;
  assign waits = mode_auto || order_auto;

  // High-first order needs a streamed operand of more than one slice.
  function automatic logic sliced(input prec_e streamed);
    return streamed != PREC_INT4;
  endfunction

  // DECISION
  decide_state_e                state;
  logic          [ COUNT_W-1:0] held_act;
  logic          [ COUNT_W-1:0] held_wgt;
  logic          [ COUNT_W-1:0] held_half;  // ring-row floor of high-first order
  logic          [ COUNT_W-1:0] held_floor;  // fetch floor of mode W
  logic          [         7:0] margin_bits;  // MARGIN, shifted a bit per step
  logic          [ COUNT_W-1:0] held_double;  // weights fetched for every tile
  logic          [ COUNT_W-1:0] held_fetch;  // weight fetch of a held super-tile
  logic          [ COUNT_W-1:0] held_tile;  // mode W estimate of one tile
  logic          [ COUNT_W-1:0] held_lead;  // dense cycles of one mode A tile
  logic          [ COUNT_W-1:0] fetch_left;  // fetch not hidden behind the last mode A tile
  logic          [ COUNT_W-1:0] first_tile;
  logic          [ COUNT_W-1:0] stay_floor;  // mode W after mode W
  logic          [ COUNT_W-1:0] switch_part;
  logic          [   COUNT_W:0] switch_floor;  // mode W after mode A
  logic          [ COUNT_W-1:0] held_compared;  // mode W estimate raised to its floor
  logic          [  DIFF_W-1:0] gain_w;  // cycles saved by moving to mode W
  logic          [  DIFF_W-1:0] gain_a;
  logic                         gain_w_borrow;  // owed by the upper half of gain_w
  logic                         gain_a_borrow;
  logic                         next_mode_w;
  logic          [ COUNT_W-1:0] merged;  // estimate of the chosen mode
  logic          [SCALED_W-1:0] scaled;
  logic                         scaled_carry;  // owed to the upper half of scaled
  logic          [SCALED_W-1:0] margin_term;  // the merged estimate shifted to the bit of this step
  logic          [SCALED_W-1:0] margin_addend;
  logic          [         2:0] step;
  logic          [  DIFF_W-1:0] limit;
  logic                         next_high_first;
  logic                         decided;
  logic                         ended;  // the sequencer closed the current super-tile
  logic                         offer_fixed;
  logic                         offer_decided;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      state <= DEC_IDLE;
    end else begin
      case (state)
        DEC_IDLE: if (report && waits) state <= DEC_FLOOR;
        DEC_FLOOR: state <= DEC_FIRST;
        DEC_FIRST: state <= DEC_SWITCH;
        DEC_SWITCH: state <= DEC_PICK;
        DEC_PICK: state <= DEC_GAIN;
        DEC_GAIN: state <= DEC_COMPARE;
        DEC_COMPARE: state <= DEC_MODE;
        DEC_MODE: state <= DEC_SCALE;
        DEC_SCALE: if (step == 3'd7) state <= DEC_SETTLE;
        DEC_SETTLE: state <= DEC_LIMIT;
        DEC_LIMIT: state <= DEC_ORDER;
        DEC_ORDER: state <= DEC_IDLE;
        default: state <= DEC_IDLE;
      endcase
    end
  end

  // The gains and the margin sum are split in two halves, and the borrow or carry of the lower
  // half reaches the upper half a cycle later, so each adder is short. The last carry of the
  // margin sum is added in DEC_SETTLE.
  assign margin_term = step == '0 ? SCALED_W'(next_mode_w ? held_wgt : held_act) : margin_addend;

  always_ff @(posedge clk) begin
    case (state)
      DEC_IDLE: begin
        held_act <= estimate_act;
        held_wgt <= estimate_wgt;
        held_half <= dense >> 1;
        held_floor <= dense >> floor_shift;
        held_double <= dense[COUNT_W-1] ? '1 : dense << 1;
        margin_bits <= margin;
        held_fetch <= dense >> fetch_shift;
        held_tile <= estimate_wgt >> tiles_shift;
        held_lead <= dense >> lead_shift;
      end
      DEC_FLOOR: begin
        stay_floor  <= held_floor > held_wgt ? held_floor : held_wgt;
        switch_part <= held_wgt - held_tile;
        fetch_left  <= held_fetch > held_lead ? held_fetch - held_lead : '0;
      end
      DEC_FIRST: begin
        first_tile <= fetch_left > held_tile ? fetch_left : held_tile;
      end
      DEC_SWITCH: begin
        switch_floor <= {1'b0, switch_part} + {1'b0, first_tile};
      end
      DEC_PICK: begin
        // After mode A the weights of the super-tile are fetched at one word a cycle while the
        // last mode A tile runs, and the first mode W tile waits for what is left.
        if (!weights_held || order_forced && sliced(wgt_prec)) held_compared <= held_double;
        else if (mode_w) held_compared <= stay_floor;
        else held_compared <= switch_floor[COUNT_W] ? '1 : switch_floor[COUNT_W-1:0];
      end
      DEC_GAIN: begin
        {gain_w_borrow, gain_w[GAIN_LOW_W-1:0]} <= {1'b0, held_act[GAIN_LOW_W-1:0]}
            - {1'b0, held_compared[GAIN_LOW_W-1:0]};
        {gain_a_borrow, gain_a[GAIN_LOW_W-1:0]} <= {1'b0, held_compared[GAIN_LOW_W-1:0]}
            - {1'b0, held_act[GAIN_LOW_W-1:0]};
      end
      DEC_COMPARE: begin
        gain_w[DIFF_W-1:GAIN_LOW_W] <= {1'b0, held_act[COUNT_W-1:GAIN_LOW_W]}
            - {1'b0, held_compared[COUNT_W-1:GAIN_LOW_W]} - (DIFF_W - GAIN_LOW_W)'(gain_w_borrow);
        gain_a[DIFF_W-1:GAIN_LOW_W] <= {1'b0, held_compared[COUNT_W-1:GAIN_LOW_W]}
            - {1'b0, held_act[COUNT_W-1:GAIN_LOW_W]} - (DIFF_W - GAIN_LOW_W)'(gain_a_borrow);
      end
      DEC_MODE: begin
        next_mode_w <= mode_forced_w;
        if (mode_auto) begin
          if (!mode_w) begin
            next_mode_w <= !gain_w[DIFF_W-1] && gain_w != '0 && gain_w >= DIFF_W'(threshold);
          end else begin
            next_mode_w <= gain_a[DIFF_W-1] || gain_a == '0 || gain_a < DIFF_W'(threshold);
          end
        end
        scaled       <= '0;
        scaled_carry <= 1'b0;
        step         <= '0;
      end
      DEC_SCALE: begin
        merged <= next_mode_w ? held_wgt : held_act;
        {scaled_carry, scaled[SCALED_LOW_W-1:0]} <= {1'b0, scaled[SCALED_LOW_W-1:0]}
            + {1'b0, margin_bits[0] ? margin_term[SCALED_LOW_W-1:0] : '0};
        scaled[SCALED_W-1:SCALED_LOW_W] <= scaled[SCALED_W-1:SCALED_LOW_W]
            + (margin_bits[0] ? margin_term[SCALED_W-1:SCALED_LOW_W] : '0)
            + (SCALED_W - SCALED_LOW_W)'(scaled_carry);
        margin_addend <= margin_term << 1;
        margin_bits <= margin_bits >> 1;
        step <= step + 1'b1;
      end
      DEC_SETTLE: begin
        scaled[SCALED_W-1:SCALED_LOW_W] <= scaled[SCALED_W-1:SCALED_LOW_W]
            + (SCALED_W - SCALED_LOW_W)'(scaled_carry);
        scaled_carry <= 1'b0;
      end
      DEC_LIMIT: begin
        limit <= {1'b0, merged} + DIFF_W'(scaled >> MARGIN_SHIFT);
      end
      DEC_ORDER: begin
        next_high_first <= sliced(next_mode_w ? wgt_prec : act_prec) &&
            (order_forced || (order_auto && !next_mode_w && {1'b0, held_half} <= limit));
      end
      default: ;
    endcase
  end

  // OFFER
  // Without an automatic field the choice is the same for every super-tile and is offered as
  // soon as the sequencer closes the previous one. Otherwise it also waits for the decision.
  assign offer_fixed   = !waits && super_tile_end;
  assign offer_decided = waits && decided && (ended || super_tile_end);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid      <= 1'b0;
      mode_w     <= 1'b0;
      high_first <= 1'b0;
      ended      <= 1'b0;
      decided    <= 1'b0;
    end else if (start) begin
      valid      <= 1'b1;
      mode_w     <= mode_forced_w;
      high_first <= order_forced && sliced(mode_forced_w ? wgt_prec : act_prec);
      ended      <= 1'b0;
      decided    <= 1'b0;
    end else begin
      if (offer_fixed) begin
        valid      <= 1'b1;
        high_first <= order_forced && sliced(mode_w ? wgt_prec : act_prec);
      end else if (offer_decided) begin
        valid      <= 1'b1;
        mode_w     <= next_mode_w;
        high_first <= next_high_first;
      end else if (ready) begin
        valid <= 1'b0;
      end

      if (offer_decided) ended <= 1'b0;
      else if (waits && super_tile_end) ended <= 1'b1;

      if (offer_decided) decided <= 1'b0;
      else if (state == DEC_ORDER) decided <= 1'b1;
    end
  end

  assign busy = state != DEC_IDLE;

endmodule
