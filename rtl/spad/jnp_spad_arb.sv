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
  localparam int NUM_CLIENT = NUM_REQ - 1;
  localparam int LAST = NUM_REQ - 1;

  logic                  last_first;
  logic                  any_urgent;
  logic [   NUM_REQ-1:0] eligible;
  logic [ NUM_FIXED-1:0] fixed;
  logic [ NUM_FIXED-1:0] fixed_grant;
  logic [   NUM_ROT-1:0] rotating;
  logic [   NUM_ROT-1:0] ahead;
  logic [   NUM_ROT-1:0] rot_grant;
  logic [   NUM_ROT-1:0] rot_mask_q;  // rotating requesters after the last one served
  logic [NUM_CLIENT-1:0] aged;
  logic [NUM_CLIENT-1:0] aged_ahead;
  logic [NUM_CLIENT-1:0] aged_head;
  logic                  aged_go;
  logic [NUM_CLIENT-1:0] aged_mask_q;  // clients after the last aged one served

  // ELIGIBILITY
  assign last_first = req[LAST] && urgent[LAST];
  assign any_urgent = |(req[NUM_CLIENT-1:0] & urgent[NUM_CLIENT-1:0]);
  assign eligible = req & ~(needs_read &{NUM_REQ{slot_busy}});

  // NORMAL ORDER
  assign fixed = eligible[NUM_FIXED-1:0];
  assign fixed_grant = fixed & (~fixed + 1'b1);

  assign rotating = eligible[NUM_FIXED+:NUM_ROT];
  assign ahead = rotating & rot_mask_q;
  assign rot_grant = |ahead ? ahead & (~ahead + 1'b1) : rotating & (~rotating + 1'b1);

  // AGED ORDER
  // Aged clients share one rotation, the fixed ports included. The head of the rotation is
  // picked before the write-back slot is looked at, and a head that must read the RAM while the
  // slot is taken holds the bank until the slot frees, at most three cycles. Passing it over
  // would let aged full writes keep the slot taken and the pointer move past it.
  assign aged = req[NUM_CLIENT-1:0] & urgent[NUM_CLIENT-1:0];
  assign aged_ahead = aged & aged_mask_q;
  assign aged_head = |aged_ahead ? aged_ahead & (~aged_ahead + 1'b1) : aged & (~aged + 1'b1);
  assign aged_go = |(aged_head & eligible[NUM_CLIENT-1:0]);

  // GRANT
  // An aged scrub read goes ahead of every client, even while it waits for the write-back slot,
  // because clients that keep the bank busy would otherwise hold it off.
  always_comb begin
    grant = '0;
    if (last_first) begin
      grant[LAST] = eligible[LAST];
    end else if (any_urgent) begin
      grant[NUM_CLIENT-1:0] = aged_go ? aged_head : '0;
    end else if (|fixed) begin
      grant[NUM_FIXED-1:0] = fixed_grant;
    end else if (|rotating) begin
      grant[NUM_FIXED+:NUM_ROT] = rot_grant;
    end else begin
      grant[LAST] = eligible[LAST];
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_mask_q <= '1;
    end else if (!last_first && !any_urgent && !(|fixed) && |rotating) begin
      rot_mask_q <= ~(rot_grant | (rot_grant - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_mask_q <= '1;
    end else if (!last_first && aged_go) begin
      aged_mask_q <= ~(aged_head | (aged_head - 1'b1));
    end
  end

endmodule
