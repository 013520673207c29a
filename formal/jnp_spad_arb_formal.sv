// Grant and wait-bound checks of one scratchpad bank for the proof.
module jnp_spad_arb_formal
  import jnp_pkg::*;
#(
    parameter int MAX_WAIT = 32,
    parameter int SCRUB_WAIT = 18,
    parameter int NUM_PORTS = 10,
    parameter bit WATCH_SCRUB = 1'b0  // count the scrubber's wait, else a client's
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           init_busy,
    input logic [          NUM_PORTS-1:0] port_valid,
    input logic [          NUM_PORTS-1:0] port_write,
    input logic [          NUM_PORTS-1:0] port_full,
    input logic                           scrub_request,
    input logic [$clog2(NUM_PORTS+2)-1:0] watch
);

  localparam int NUM_FIXED = 2;
  localparam int NUM_REQ = NUM_PORTS + 1;
  localparam int SCRUB = NUM_PORTS;
  localparam int AGE_W = 4;
  localparam logic [AGE_W-1:0] PORT_AGE_LIMIT = 4'd8;
  localparam logic [AGE_W-1:0] SCRUB_AGE_LIMIT = '1;
  localparam int WAIT_W = 6;

  logic [  NUM_REQ-1:0]                      req_valid;
  logic [  NUM_REQ-1:0]                      req_write;
  logic [  NUM_REQ-1:0]                      req_urgent;
  logic [  NUM_REQ-1:0][   SPAD_WADDR_W-1:0] req_addr;
  logic [  NUM_REQ-1:0][SPAD_WORD_BYTES-1:0] req_wmask;
  logic [  NUM_REQ-1:0]                      grant;
  logic [NUM_PORTS-1:0][          AGE_W-1:0] age;
  logic [    AGE_W-1:0]                      scrub_age;
  logic                                      scrub_grant;
  logic [NUM_PORTS-1:0]                      port_grant;

  // RESET AND INITIALIZATION
  // The proof starts in reset, and initialization ends once and stays ended until the next reset.
  logic                                      started = 1'b0;
  logic                                      init_seen;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) init_seen <= 1'b0;
    else if (!init_busy) init_seen <= 1'b1;
  end

  m_reset :
  assume property (@(posedge clk) started || !rst_n);
  m_init_in_reset :
  assume property (@(posedge clk) rst_n || init_busy);
  m_init_once :
  assume property (@(posedge clk) !init_seen || !init_busy || !rst_n);

  // CLIENTS
  // Addresses and write data never reach a grant, so they are left at zero, and a write mask
  // matters only as full or partial. A waiting request, the scrubber's included, is held until it
  // is granted. Software may clear SCRUB_CONTROL.ENABLE under a waiting scrub read, which the
  // proof leaves out, because withdrawing a request only shortens the waits of the others.
  logic [NUM_PORTS-1:0] last_wait;
  logic [NUM_PORTS-1:0] last_write;
  logic [NUM_PORTS-1:0] last_full;

  always_ff @(posedge clk) begin
    last_wait  <= rst_n ? port_valid & ~port_grant : '0;
    last_write <= port_write;
    last_full  <= port_full;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hold
    m_held :
    assume property (@(posedge clk) !rst_n || !last_wait[p] || port_valid[p] &&
                     port_write[p] == last_write[p] && port_full[p] == last_full[p]);
  end

  logic scrub_last_wait;

  always_ff @(posedge clk) scrub_last_wait <= rst_n && scrub_request && !scrub_grant;

  m_scrub_held :
  assume property (@(posedge clk) !rst_n || !scrub_last_wait || scrub_request);

  m_scrub_after_init :
  assume property (@(posedge clk) !init_busy || !scrub_request);

  // AGING, AS IN JNP_SPAD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!port_valid[p] || port_grant[p] || init_busy) begin
          age[p] <= '0;
        end else if (age[p] != PORT_AGE_LIMIT) begin
          age[p] <= age[p] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_age <= '0;
    end else if (!scrub_request || scrub_grant) begin
      scrub_age <= '0;
    end else if (scrub_age != SCRUB_AGE_LIMIT) begin
      scrub_age <= scrub_age + 1'b1;
    end
  end

  // BANK
  always_comb begin
    req_valid = '0;
    if (!init_busy) req_valid = {scrub_request, port_valid};
    for (int p = 0; p < NUM_PORTS; p++) req_urgent[p] = age[p] == PORT_AGE_LIMIT;
    req_urgent[SCRUB] = scrub_age == SCRUB_AGE_LIMIT;
  end

  assign req_write = {1'b0, port_write};
  assign req_addr  = '0;

  always_comb begin
    req_wmask = '0;
    for (int p = 0; p < NUM_PORTS; p++) req_wmask[p] = {SPAD_WORD_BYTES{port_full[p]}};
  end
  assign port_grant  = grant[NUM_PORTS-1:0];
  assign scrub_grant = grant[SCRUB];

  jnp_spad_bank #(
      .NUM_REQ  (NUM_REQ),
      .NUM_FIXED(NUM_FIXED)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_write (req_write),
      .req_urgent(req_urgent),
      .req_addr  (req_addr),
      .req_wdata ('0),
      .req_wmask (req_wmask),
      .grant     (grant),
      .init_busy (init_busy),
      .init_row  ('0),
      .ram_read  (),
      .ram_write (),
      .ram_addr  (),
      .ram_wdata (),
      .ram_rdata ('0),
      .rsp_valid (),
      .rsp_port  (),
      .rsp_rdata (),
      .rsp_error (),
      .corrected (),
      .ded_valid (),
      .ded_waddr ()
  );

  // WAIT COUNT
  // One requester, picked freely at the start and kept, has its wait counted.
  logic [$clog2(NUM_REQ)-1:0] last_watched;
  logic [         WAIT_W-1:0] wait_count;
  logic [         WAIT_W-1:0] wait_limit;

  always_ff @(posedge clk) last_watched <= watch;

  m_watch_kept :
  assume property (@(posedge clk) !started || watch == last_watched);
  m_watch_range :
  assume property (@(posedge clk) WATCH_SCRUB ? watch == SCRUB : watch < NUM_PORTS);

  always_ff @(posedge clk) begin
    if (!rst_n) wait_count <= '0;
    else if (req_valid[watch] && !grant[watch]) wait_count <= wait_count + 1'b1;
    else wait_count <= '0;
  end

  assign wait_limit = watch == SCRUB ? WAIT_W'(SCRUB_WAIT) : WAIT_W'(MAX_WAIT);

  // GRANTS
  a_one_grant :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);
  a_grant_needs_request :
  assert property (@(posedge clk) !rst_n || (grant & ~req_valid) == '0);
  a_wait_bound :
  assert property (@(posedge clk) !rst_n || !req_valid[watch] || grant[watch] ||
                   wait_count < wait_limit);

  // INVARIANTS FOR INDUCTION
  logic [NUM_PORTS-1:0] aged_mask;
  logic [NUM_REQ-NUM_FIXED-2:0] rot_mask;

  assign aged_mask = u_bank.u_arb.aged_mask_q;
  assign rot_mask  = u_bank.u_arb.rot_mask_q;

  a_aged_mask_shape :
  assert property (@(posedge clk) !rst_n || ((aged_mask << 1) & ~aged_mask) == '0);
  a_rot_mask_shape :
  assert property (@(posedge clk) !rst_n || ((rot_mask << 1) & ~rot_mask) == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_age_range
    a_age_range :
    assert property (@(posedge clk) !rst_n || age[p] <= PORT_AGE_LIMIT);
  end

  a_age_follows_wait :
  assert property (@(posedge clk) !rst_n || !started || WATCH_SCRUB ||
                   age[watch] == (wait_count < WAIT_W'(PORT_AGE_LIMIT) ? AGE_W'(wait_count) :
                                  PORT_AGE_LIMIT));
  a_scrub_age_follows_wait :
  assert property (@(posedge clk) !rst_n || !started || !WATCH_SCRUB ||
                   scrub_age == (wait_count < WAIT_W'(SCRUB_AGE_LIMIT) ? AGE_W'(wait_count) :
                                 SCRUB_AGE_LIMIT));

endmodule
