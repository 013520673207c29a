// Splits each row into INCR bursts that end at 512-byte boundaries.
module jnp_dma_bursts
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      purge,
    input  logic      plan_valid,
    output logic      plan_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The scratchpad word count serves the store reader.
    input  row_plan_t plan,
    // verilator lint_on UNUSEDSIGNAL
    output logic      burst_valid,
    input  logic      burst_ready,
    output burst_t    burst,
    output logic      busy
);

  // ROW IN PROGRESS
  logic                     active;
  logic                     first;
  logic   [BEAT_ADDR_W-1:0] beat_addr;
  logic   [ROW_BEATS_W-1:0] left_m1;
  logic                     xfer_last;
  logic   [            3:0] tag;
  align_t                   align;
  logic   [    CHUNK_W-1:0] chunk;

  logic                     emit;
  logic   [            3:0] room_m1;
  logic   [ROW_BEATS_W-1:0] left_next;
  logic   [            3:0] plan_room_m1;
  // The last burst of the row is known a cycle ahead, because comparing the beats left with the
  // room in the cycle of the emit put that compare in front of the row walker's step, which
  // missed the clock by 133 ps in the whole block.
  logic                     last;
  logic   [            3:0] len_m1;

  // BURST SLOTS
  logic   [            1:0] slot_valid;
  logic                     offer_slot;  // slot offered on the output
  logic                     fill_slot;  // slot that an emitted burst writes
  burst_t                   slot_burst                                      [2];

  // A burst stops at the next 16-beat boundary, so it never crosses 4 KiB.
  assign room_m1 = ~beat_addr[3:0];
  assign left_next = left_m1 - ROW_BEATS_W'(room_m1) - 1'b1;
  assign plan_room_m1 = ~plan.ext_addr[8:5];
  assign len_m1 = last ? left_m1[3:0] : room_m1;
  assign emit = active && slot_valid != 2'b11;
  assign plan_ready = !purge && (!active || (emit && last));
  assign busy = active || slot_valid != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || purge) begin
      active <= 1'b0;
    end else if (plan_valid && plan_ready) begin
      active <= 1'b1;
    end else if (emit && last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid && plan_ready) begin
      first <= 1'b1;
      beat_addr <= plan.ext_addr[AXI_ADDR_W-1:5];
      left_m1 <= plan.beats_m1;
      xfer_last <= plan.xfer_last;
      tag <= plan.tag;
      align <= plan.align;
      chunk <= plan.spad_addr[SPAD_ADDR_W-1:5];
      last <= plan.beats_m1 <= ROW_BEATS_W'(plan_room_m1);
    end else if (emit) begin
      first <= 1'b0;
      beat_addr <= {beat_addr[BEAT_ADDR_W-1:4] + 1'b1, 4'd0};
      left_m1 <= left_next;
      last <= left_next <= ROW_BEATS_W'(15);
    end
  end

  // BURST OUTPUT
  // Two slots hold the bursts, and the output offers the one that the pointer selects. A burst
  // is emitted only into a slot that was empty at the start of the cycle, so the splitter and
  // the row walker behind it advance on flops, and the ready of the issue logic, which a write
  // response error or a flush stops in the same cycle, only clears a slot and moves the pointer.
  // The valid of the offered slot has a flop of its own, so the issue logic and the wide burst
  // order queue behind it start from a flop and not from the slot mux.
  logic [1:0] slot_valid_next;
  logic       offer_next;
  logic       offer_valid;

  assign burst_valid = offer_valid;
  assign burst = slot_burst[offer_slot];
  assign fill_slot = slot_valid[offer_slot] ? !offer_slot : offer_slot;

  always_comb begin
    slot_valid_next = slot_valid;
    offer_next = offer_slot;
    if (burst_valid && burst_ready) begin
      slot_valid_next[offer_slot] = 1'b0;
      offer_next = !offer_slot;
    end
    if (emit) slot_valid_next[fill_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || purge) begin
      slot_valid  <= '0;
      offer_slot  <= 1'b0;
      offer_valid <= 1'b0;
    end else begin
      slot_valid  <= slot_valid_next;
      offer_slot  <= offer_next;
      offer_valid <= slot_valid_next[offer_next];
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      slot_burst[fill_slot].beat_addr <= beat_addr;
      slot_burst[fill_slot].len_m1 <= len_m1;
      slot_burst[fill_slot].row_first <= first;
      slot_burst[fill_slot].row_last <= last;
      slot_burst[fill_slot].xfer_last <= xfer_last && last;
      slot_burst[fill_slot].tag <= tag;
      slot_burst[fill_slot].align <= align;
      slot_burst[fill_slot].chunk <= chunk;
    end
  end

endmodule
