// Skip map, first-row occupancy and residue fault of one queue word.
module jnp_pe_decode
  import jnp_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Only the zero map, residues, row count and mode of the word are read.
    input  queue_word_t             word,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [LANES-1:0] nonzero,
    output logic        [      1:0] row_live,      // row 0 and row 1 hold a nonzero slice
    output logic        [      1:0] row_multiple,  // and hold two or more
    output logic                    fault
);

  localparam int SLICE_IDX_W = $clog2(LANES);

  logic [1:0] lg;  // log2 of slices per queue element
  logic [1:0] mask;
  logic [LANES-1:0] steps;
  logic [LANES-1:0] span;
  logic [7:0] rows_low;  // slices of rows 0 and 1, four places each

  // NONZERO MAP
  // In diagonal mode bit i stands for step i, the digit position i of every channel at once. A
  // high-first word holds one slice per entry, all of the same position.
  always_comb begin
    lg = '0;
    if (!word.mode.high_first) begin
      case (word.mode.queue_prec)
        PREC_INT4: lg = 2'd0;
        PREC_INT8: lg = 2'd1;
        default:   lg = 2'd2;
      endcase
    end
    mask  = {lg == 2'd2, lg != 2'd0};
    steps = '0;
    for (int s = 0; s < LANES; s++) begin
      if (!word.zero_map[s]) steps[SLICE_IDX_W'(2'(s)&mask)] = 1'b1;
    end
    span = '1;
    if ((32'(word.rows) << lg) < LANES) span = ~(LANES'('1) << (32'(word.rows) << lg));
    nonzero = word.mode.diagonal ? steps : ~word.zero_map & span;
  end

  // FIRST TWO ROWS
  // The first two rows lie in the low eight slices, so their occupancy is taken from the zero map
  // and the row count rather than through the span shift.
  always_comb begin
    case (lg)
      2'd0: rows_low = {3'b000, ~word.zero_map[1], 3'b000, ~word.zero_map[0]};
      2'd1: rows_low = {2'b00, ~word.zero_map[3:2], 2'b00, ~word.zero_map[1:0]};
      default: rows_low = ~word.zero_map[7:0];
    endcase
    if (word.mode.diagonal) rows_low = {4'b0000, steps[3:0]};
    if (word.rows == '0) rows_low[3:0] = '0;
    if (word.rows < 6'd2) rows_low[7:4] = '0;
    for (int r = 0; r < 2; r++) begin
      row_live[r] = rows_low[4*r+:4] != '0;
      row_multiple[r] = $countones(rows_low[4*r+:4]) > 1;
    end
  end

  // RESIDUE FAULT
  // A zero-marked slice with a nonzero residue was skipped although it may have carried a value.
  always_comb begin
    fault = 1'b0;
    for (int s = 0; s < LANES; s++) begin
      if (word.zero_map[s] && word.slice_res[s] != 2'd0) fault = 1'b1;
    end
  end

endmodule
