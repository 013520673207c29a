// Adds the lower passes of a high-first tile to its stored top pass for write-back or output.
module jnp_acc_combine
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
#(
    parameter int SLOT_W = REGION_W + PE_IDX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // BEAT OF LOWER-PASS SUMS
    input  logic                              in_valid,
    input  logic                              in_write,     // an active beat, else only a tile end
    input  logic [     SLOT_W-1:0]            in_slot,
    input  logic [DRAIN_LANES-1:0][ACC_W-1:0] in_values,
    input  logic                              in_half1,
    input  logic [DRAIN_LANES-1:0]            in_used,      // lanes that carry outputs
    input  logic [   ROTATE_W-1:0]            in_rotate,
    input  logic                              in_tile_end,
    input  logic [ ERR_ADDR_W-1:0]            in_addr,
    output logic                              in_pop,

    // DIRECT TILE, sums leave as output beats
    input logic        in_direct,
    input beat_flags_t in_flags,

    // SRAM READ, returns in order
    output logic                             rd_valid,
    input  logic                             rd_grant,
    output logic [ ACC_ROW_W-1:0]            rd_row,
    output logic [  ROTATE_W-1:0]            rd_rotate,
    output logic [HALF_LANES-1:0]            rd_lanes,
    input  logic                             ret_valid,
    input  logic [HALF_LANES-1:0][ACC_W-1:0] ret_data,

    // SRAM WRITE-BACK
    output logic                             wb_valid,
    input  logic                             wb_grant,
    output logic [ ACC_ROW_W-1:0]            wb_row,
    output logic [  ROTATE_W-1:0]            wb_rotate,
    output logic [HALF_LANES-1:0][ACC_W-1:0] wb_data,

    // SUMS OF A DIRECT TILE
    output logic                                    sum_valid,
    output logic                                    sum_high,   // lanes 8 to 15 of the beat
    output logic                                    sum_last,   // last half of the beat
    output logic        [  PE_IDX_W-1:0]            sum_pe,
    output logic                                    sum_upper,
    output logic        [HALF_LANES-1:0][ACC_W-1:0] sum_data,
    output beat_flags_t                             sum_flags,
    output logic        [           2:0]            sums_owed,  // beats read and not yet sent

    output logic                  commit,      // the last write of a tile has landed
    output logic                  direct_end,  // the last sum of a direct tile has left
    output logic                  fail,        // residue mismatch of a combining add
    output logic [ERR_ADDR_W-1:0] fail_addr,
    output logic                  busy
);

  localparam int PENDING_DEPTH = 4;
  localparam int WB_DEPTH = 4;
  localparam int HALF_COUNT_W = $clog2(WB_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic                  half1;
    logic [ROTATE_W-1:0]   rotate;
    logic                  tile_end;
    logic [ERR_ADDR_W-1:0] addr;
    logic                  direct;
    beat_flags_t           flags;
  } pending_t;

  typedef struct packed {
    logic [ACC_ROW_W-1:0]             row;
    logic [ROTATE_W-1:0]              rotate;
    logic [HALF_LANES-1:0][ACC_W-1:0] data;
    logic                             tile_end;
  } write_back_t;

  write_back_t                               wb_head;

  // READ ISSUE
  // A read is issued only against room for its write-back, so returns never wait.
  logic                                      issue_half;
  logic                                      pending_push;
  logic                                      pending_valid;
  pending_t                                  pending_in;
  pending_t                                  pending_head;
  logic                                      pending_pop;
  logic        [$clog2(PENDING_DEPTH+1)-1:0] pending_count;
  logic        [           HALF_COUNT_W-1:0] halves_out;  // reads granted and not yet written back
  logic                                      room;

  assign room = halves_out < HALF_COUNT_W'(WB_DEPTH) && (issue_half || pending_count < ($clog2(
      PENDING_DEPTH + 1
  ))'(PENDING_DEPTH));
  assign rd_valid = in_valid && in_write && room;
  assign rd_row = {in_slot, issue_half};
  assign rd_rotate = in_rotate;
  assign rd_lanes = issue_half ? in_used[DRAIN_LANES-1:HALF_LANES] : in_used[HALF_LANES-1:0];
  assign pending_push = rd_grant && !issue_half;

  // An entry without a write only closes its tile, once every earlier write has landed.
  assign in_pop = in_valid && (in_write ? rd_grant && (issue_half || !in_half1) : !busy);
  assign commit = in_valid && !in_write && in_tile_end && !in_direct && !busy ||
      wb_grant && wb_head.tile_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) issue_half <= 1'b0;
    else if (in_pop) issue_half <= 1'b0;
    else if (rd_grant) issue_half <= 1'b1;
  end

  always_comb begin
    pending_in          = '0;
    pending_in.slot     = in_slot;
    pending_in.half1    = in_half1;
    pending_in.rotate   = in_rotate;
    pending_in.tile_end = in_tile_end;
    pending_in.addr     = in_addr;
    pending_in.direct   = in_direct;
    pending_in.flags    = in_flags;
  end

  jnp_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (pending_push),
      .in_ready (),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(pending_pop),
      .out_data (pending_head),
      .count    (pending_count)
  );

  // LOWER-PASS HALVES
  // Each granted read queues the half of the beat that its return adds, so the adds read a
  // register. With both halves queued per beat, ret_half picked the lane operands in front of the
  // adds and missed the clock by 163 ps. Reads in flight never exceed the write-back room.
  logic [HALF_LANES-1:0][ACC_W-1:0] lower_in;
  logic [HALF_LANES-1:0][ACC_W-1:0] lower;

  assign lower_in = issue_half ? in_values[DRAIN_LANES-1:HALF_LANES] : in_values[HALF_LANES-1:0];

  jnp_fifo #(
      .WIDTH(HALF_LANES * ACC_W),
      .DEPTH(WB_DEPTH)
  ) u_lower (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rd_grant),
      .in_ready (),
      .in_data  (lower_in),
      .out_valid(),
      .out_ready(ret_valid),
      .out_data (lower),
      .count    ()
  );

  // ADD
  logic                                    ret_half;
  logic        [HALF_LANES-1:0][ACC_W-1:0] sum;
  logic        [HALF_LANES-1:0][      1:0] wrap;
  logic        [HALF_LANES-1:0][      1:0] operand_res;
  logic                                    added;
  write_back_t                             added_entry;
  logic        [HALF_LANES-1:0][      1:0] added_wrap;
  logic        [           1:0]            added_res;
  logic        [ERR_ADDR_W-1:0]            added_addr;
  logic                                    added_direct;
  logic                                    added_last;
  beat_flags_t                             added_flags;

  assign pending_pop = ret_valid && pending_valid && (ret_half || !pending_head.half1);

  // A signed overflow leaves the stored sum 2^32 away from the true one, and 2^32 = 1 (mod 3).
  // The wrap of each lane is registered and summed over the lanes in the next stage, beside the
  // residues of the sums, because the sum behind the add missed the clock after the lane select.
  always_comb begin
    for (int l = 0; l < HALF_LANES; l++) begin
      sum[l] = ret_data[l] + lower[l];
      if (!ret_data[l][ACC_W-1] && !lower[l][ACC_W-1] && sum[l][ACC_W-1]) wrap[l] = 2'd1;
      else if (ret_data[l][ACC_W-1] && lower[l][ACC_W-1] && !sum[l][ACC_W-1]) wrap[l] = 2'd2;
      else wrap[l] = 2'd0;
      operand_res[l] = mod3_add(mod3_value(ret_data[l]), mod3_value(lower[l]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ret_half <= 1'b0;
      added    <= 1'b0;
    end else begin
      added <= ret_valid;
      if (pending_pop) ret_half <= 1'b0;
      else if (ret_valid) ret_half <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid) begin
      added_entry.row      <= {pending_head.slot, ret_half};
      added_entry.rotate   <= pending_head.rotate;
      added_entry.data     <= sum;
      added_entry.tile_end <= pending_head.tile_end && (ret_half || !pending_head.half1);
      added_wrap           <= wrap;
      added_res            <= mod3_sum8(operand_res);
      added_addr           <= pending_head.addr;
      added_direct         <= pending_head.direct;
      added_last           <= ret_half || !pending_head.half1;
      added_flags          <= pending_head.flags;
    end
  end

  // RESIDUE OF THE ADD
  logic [HALF_LANES-1:0][1:0] sum_res;

  always_comb begin
    for (int l = 0; l < HALF_LANES; l++) sum_res[l] = mod3_value(added_entry.data[l]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) fail <= 1'b0;
    else fail <= added && mod3_add(mod3_sum8(sum_res), mod3_sum8(added_wrap)) != added_res;
  end

  always_ff @(posedge clk) begin
    if (added) fail_addr <= added_addr;
  end

  // WRITE-BACK QUEUE
  jnp_fifo #(
      .WIDTH($bits(write_back_t)),
      .DEPTH(WB_DEPTH)
  ) u_write_back (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (added && !added_direct),
      .in_ready (),
      .in_data  (added_entry),
      .out_valid(wb_valid),
      .out_ready(wb_grant),
      .out_data (wb_head),
      .count    ()
  );

  assign wb_row    = wb_head.row;
  assign wb_rotate = wb_head.rotate;
  assign wb_data   = wb_head.data;

  // DIRECT SUMS
  // The sums of a direct tile leave from the add register, so their reads are freed on return.
  logic free_direct;

  assign sum_valid = added && added_direct;
  assign sum_high = added_entry.row[0];
  assign sum_last = added_last;
  assign sum_pe = added_entry.row[PE_IDX_W+1:2];
  assign sum_upper = added_entry.row[1];
  assign sum_data = added_entry.data;
  assign sum_flags = added_flags;
  assign free_direct = ret_valid && pending_head.direct;
  assign direct_end = in_valid && !in_write && in_tile_end && in_direct && !busy ||
      sum_valid && added_entry.tile_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      halves_out <= '0;
      sums_owed  <= '0;
    end else begin
      halves_out <= halves_out + HALF_COUNT_W'(rd_grant) - HALF_COUNT_W'(wb_grant) -
          HALF_COUNT_W'(free_direct);
      sums_owed <= sums_owed + 3'(pending_push && in_direct) - 3'(sum_valid && sum_last);
    end
  end

  assign busy = halves_out != '0 || pending_count != '0 || added || fail;

  function automatic logic [1:0] mod3_sum8(input logic [HALF_LANES-1:0][1:0] terms);
    return mod3_sum16({(2 * HALF_LANES)'(0), terms});
  endfunction

endmodule
