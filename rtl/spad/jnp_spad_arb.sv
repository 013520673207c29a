// Per-cycle arbiter of one scratchpad bank.
module jnp_spad_arb #(
    parameter int NUM_REQ   = 8,
    parameter int NUM_FIXED = 2
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_REQ-1:0] req,
    input  logic [NUM_REQ-1:0] needs_read,
    input  logic [NUM_REQ-1:0] urgent,
    input  logic               slot_busy,   // next RAM cycle belongs to a write-back
    output logic [NUM_REQ-1:0] grant
);

  // Requesters below NUM_FIXED have fixed priority, the last one is served only when the
  // bank is otherwise idle or when it is urgent, and the ones between rotate.
  localparam int NUM_ROT = NUM_REQ - NUM_FIXED - 1;
  localparam int LAST = NUM_REQ - 1;

  logic                 last_first;
  logic [  NUM_REQ-1:0] eligible;
  logic [  NUM_REQ-1:0] pool;
  logic [NUM_FIXED-1:0] fixed;
  logic [NUM_FIXED-1:0] fixed_grant;
  logic [  NUM_ROT-1:0] rotating;
  logic [  NUM_ROT-1:0] ahead;
  logic [  NUM_ROT-1:0] rot_grant;
  logic [  NUM_ROT-1:0] rot_mask_q;  // rotating requesters after the last one served

  // ELIGIBILITY
  // While any waiting request is urgent, only urgent requests compete. Otherwise a stream of
  // writes would keep reserving the write-back slot and lock out a read for good.
  // An urgent last requester goes ahead of every other one, even while it waits for the
  // write-back slot, because clients that keep the bank busy would otherwise hold it off.
  assign last_first = req[LAST] && urgent[LAST];
  assign eligible   = req & ~(needs_read &{NUM_REQ{slot_busy}});

  always_comb begin
    if (last_first) begin
      pool = '0;
      pool[LAST] = eligible[LAST];
    end else if (|(req & urgent)) begin
      pool = eligible & urgent;
    end else begin
      pool = eligible;
    end
  end

  // FIXED PRIORITY
  assign fixed = pool[NUM_FIXED-1:0];
  assign fixed_grant = fixed & (~fixed + 1'b1);

  // ROUND ROBIN
  assign rotating = pool[NUM_FIXED+:NUM_ROT];
  assign ahead = rotating & rot_mask_q;
  assign rot_grant = |ahead ? ahead & (~ahead + 1'b1) : rotating & (~rotating + 1'b1);

  always_comb begin
    grant = '0;
    if (|fixed) begin
      grant[NUM_FIXED-1:0] = fixed_grant;
    end else if (|rotating) begin
      grant[NUM_FIXED+:NUM_ROT] = rot_grant;
    end else begin
      grant[LAST] = pool[LAST];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_mask_q <= '1;
    end else if (!(|fixed) && |rotating) begin
      rot_mask_q <= ~(rot_grant | (rot_grant - 1'b1));
    end
  end

endmodule
