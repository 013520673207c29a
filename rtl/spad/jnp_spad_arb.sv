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
  logic [   NUM_ROT-1:0] rot_grant;
  logic [   NUM_ROT-1:0] rot_mask_q;  // rotating requesters after the last one served
  logic [NUM_CLIENT-1:0] aged;
  logic [NUM_CLIENT-1:0] aged_grant;
  logic [NUM_CLIENT-1:0] aged_mask_q;  // clients after the last aged one served

  // ELIGIBILITY
  assign last_first = req[LAST] && urgent[LAST];
  assign any_urgent = |(req[NUM_CLIENT-1:0] & urgent[NUM_CLIENT-1:0]);
  assign eligible = req & ~(needs_read &{NUM_REQ{slot_busy}});

  // AGED ORDER
  // Aged clients share one rotation, the fixed ports included. The head of the rotation is
  // picked before the write-back slot is looked at, and a head that must read the RAM while the
  // slot is taken holds the bank until the slot frees, at most three cycles. Passing it over
  // would let aged full writes keep the slot taken and the pointer move past it.
  assign aged = req[NUM_CLIENT-1:0] & urgent[NUM_CLIENT-1:0];

  // GRANT
  // In the normal order the fixed ports go first by index and the rotating ones after them from
  // the pointer on. An aged scrub read goes ahead of every client, even while it waits for the
  // write-back slot, because clients that keep the bank busy would otherwise hold it off. Each
  // grant is formed from the requesters that would go before it, and the pointers decide ahead of
  // the requests which those are, so a request passes one AND-OR level.
  logic [NUM_CLIENT-1:0][NUM_CLIENT-1:0] aged_before;  // [r][s]: s goes first among aged ones
  logic [NUM_CLIENT-1:0][NUM_CLIENT-1:0] normal_before;  // [r][s]: s goes first otherwise
  logic [NUM_CLIENT-1:0]                 aged_first;
  logic [NUM_CLIENT-1:0]                 normal_first;

  always_comb begin
    for (int r = 0; r < NUM_CLIENT; r++) begin
      for (int s = 0; s < NUM_CLIENT; s++) begin
        aged_before[r][s] = s != r && (aged_mask_q[s] && !aged_mask_q[r] ||
            aged_mask_q[s] == aged_mask_q[r] && s < r);
        if (r < NUM_FIXED) begin
          normal_before[r][s] = s < r;
        end else if (s < NUM_FIXED) begin
          normal_before[r][s] = 1'b1;
        end else begin
          normal_before[r][s] = s != r && (rot_mask_q[s-NUM_FIXED] && !rot_mask_q[r-NUM_FIXED] ||
              rot_mask_q[s-NUM_FIXED] == rot_mask_q[r-NUM_FIXED] && s < r);
        end
      end
      aged_first[r]   = (aged & aged_before[r]) == '0;
      normal_first[r] = (eligible[NUM_CLIENT-1:0] & normal_before[r]) == '0;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_CLIENT; r++) begin
      grant[r] = !last_first && eligible[r] &&
          (any_urgent ? aged[r] && aged_first[r] : normal_first[r]);
    end
    grant[LAST] = eligible[LAST] && (last_first || !any_urgent && eligible[NUM_CLIENT-1:0] == '0);
  end

  // POINTERS
  // Each pointer moves past the requester that its order granted.
  assign rot_grant  = any_urgent ? '0 : grant[NUM_FIXED+:NUM_ROT];
  assign aged_grant = any_urgent ? grant[NUM_CLIENT-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_mask_q <= '1;
    end else if (rot_grant != '0) begin
      rot_mask_q <= ~(rot_grant | (rot_grant - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_mask_q <= '1;
    end else if (aged_grant != '0) begin
      aged_mask_q <= ~(aged_grant | (aged_grant - 1'b1));
    end
  end

endmodule
