// Assertions on the scratchpad.
module jnp_spad_sva
  import jnp_pkg::*;
#(
    parameter int NUM_PORTS = 7,
    parameter int NUM_REQ = 8,
    parameter int MAX_WAIT = 32,  // cycles a held request may wait after initialization
    parameter int SCRUB_WAIT = 18  // cycles a scrub read may wait for its bank
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            init_busy,
    input logic                                            init_done,
    input logic      [ NUM_PORTS-1:0]                      port_valid,
    input logic      [ NUM_PORTS-1:0]                      port_ready,
    input logic      [ NUM_PORTS-1:0]                      port_write,
    input logic      [ NUM_PORTS-1:0][   SPAD_WADDR_W-1:0] port_addr,
    input logic      [ NUM_PORTS-1:0][    SPAD_WORD_W-1:0] port_wdata,
    input logic      [ NUM_PORTS-1:0][SPAD_WORD_BYTES-1:0] port_wmask,
    input logic      [ NUM_PORTS-1:0]                      rsp_valid,
    input logic      [ NUM_PORTS-1:0]                      rsp_error,
    input logic      [SPAD_BANKS-1:0][        NUM_REQ-1:0] bank_req,
    input logic      [SPAD_BANKS-1:0][        NUM_REQ-1:0] bank_grant,
    input logic      [SPAD_BANKS-1:0]                      ram_read,
    input logic      [SPAD_BANKS-1:0]                      ram_write,
    input logic                                            scrub_request,
    input logic                                            scrub_grant,
    input logic                                            scrub_run,
    input logic                                            scrub_pending,
    input logic      [          15:0]                      scrub_interval,
    input logic                                            err_valid,
    input err_code_e                                       err_code,
    input logic      [           3:0]                      err_extra,
    input logic      [           4:0]                      spad_ce
);

  localparam int REQUEST_W = 1 + SPAD_WADDR_W + SPAD_WORD_W + SPAD_WORD_BYTES;

  logic [  NUM_REQ-1:0][SPAD_BANKS-1:0] grant_of;
  logic [NUM_PORTS-1:0][ REQUEST_W-1:0] request;
  logic [NUM_PORTS-1:0]                 accept_read;

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int b = 0; b < SPAD_BANKS; b++) grant_of[r][b] = bank_grant[b][r];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      request[p] = {port_write[p], port_addr[p], port_wdata[p], port_wmask[p]};
      accept_read[p] = port_valid[p] && port_ready[p] && !port_write[p];
    end
  end

  // Properties that span cycles also test the sampled rst_n at both ends, because a
  // testbench may drive rst_n on the active edge, where disable iff sees it late.
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic void fail(input string msg);
    jnp_sva_pkg::failures++;
    $error("%s", msg);
  endfunction

  // RESET AND INITIALIZATION
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> port_ready == '0)
  else fail("ready during reset");

  a_no_accept_in_init :
  assert property (init_busy |-> port_ready == '0 && !scrub_grant)
  else fail("request accepted during initialization");

  a_init_done_flag :
  assert property (init_done == !init_busy)
  else fail("INIT_DONE does not follow the initializer");

  a_init_time :
  assert property ($rose(rst_n) |-> ##[0:SPAD_INIT_CYCLES+16] init_done || !rst_n)
  else fail("initialization too long");

  a_init_stays_done :
  assert property (rst_n && init_done |=> init_done || !rst_n)
  else fail("INIT_DONE fell without reset");

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    // CLIENT HANDSHAKE
    a_req_held :
    assert property (rst_n && port_valid[p] && !port_ready[p] |=> port_valid[p] || !rst_n)
    else fail("request withdrawn before ready");

    a_req_stable :
    assert property (rst_n && port_valid[p] && !port_ready[p] |=> $stable(request[p]) || !rst_n)
    else fail("request changed while waiting for ready");

    a_ready_needs_valid :
    assert property (port_ready[p] |-> port_valid[p])
    else fail("ready without a request");

    a_known :
    assert property (!$isunknown({port_valid[p], port_ready[p], rsp_valid[p]}))
    else fail("unknown handshake");

    // READ LATENCY
    a_rsp_after_read :
    assert property (accept_read[p] ##1 rst_n [* SPAD_RD_LATENCY] |-> rsp_valid[p])
    else fail("no response SPAD_RD_LATENCY cycles after a read");

    a_rsp_only_for_read :
    assert property (rsp_valid[p] |-> $past(accept_read[p], SPAD_RD_LATENCY))
    else fail("response without a read");

    a_rsp_error_known :
    assert property (rsp_valid[p] |-> !$isunknown(rsp_error[p]))
    else fail("unknown rsp_error");

    // STARVATION BOUND
    a_no_starve :
    assert property (rst_n && init_done && port_valid[p] && !port_ready[p] |->
        ##[1:MAX_WAIT] port_ready[p] || !rst_n)
    else fail("request waited longer than MAX_WAIT");

    // one bank at most grants a port
    a_one_bank :
    assert property ($onehot0(grant_of[p]))
    else fail("port granted by two banks");
  end

  // SCRUB BOUND
  a_scrub_bound :
  assert property (rst_n && scrub_request && !scrub_grant |->
      ##[1:SCRUB_WAIT] scrub_grant || !scrub_request || !rst_n)
  else fail("scrub read waited longer than SCRUB_WAIT");

  // SCRUB INTERVAL
  // Cycles in a row in which the scrubber runs with no read pending. The next read is raised
  // once SCRUB_INTERVAL of them have passed, also when the interval was just lowered.
  logic [16:0] scrub_idle;

  always_ff @(posedge clk) begin
    if (!rst_n || !scrub_run || scrub_pending) scrub_idle <= '0;
    else if (scrub_idle != '1) scrub_idle <= scrub_idle + 1'b1;
  end

  a_scrub_interval :
  assert property (scrub_run && !scrub_pending &&
                   scrub_idle >= (scrub_interval == '0 ? 17'd1 : {1'b0, scrub_interval}) |=>
                   scrub_pending || !scrub_run || !rst_n)
  else fail("no scrub read raised once SCRUB_INTERVAL had passed");

  a_scrub_grant_needs_request :
  assert property (scrub_grant |-> scrub_request)
  else fail("scrub grant without a request");

  a_scrub_one_bank :
  assert property ($onehot0(grant_of[NUM_REQ-1]))
  else fail("scrubber granted by two banks");

  for (genvar b = 0; b < SPAD_BANKS; b++) begin : g_bank

    // ARBITRATION
    a_one_grant :
    assert property ($onehot0(bank_grant[b]))
    else fail("two grants in one bank");

    a_grant_needs_req :
    assert property ((bank_grant[b] & ~bank_req[b]) == '0)
    else fail("grant without a request");

    // one RAM access a cycle, the write-back slot kept free of reads
    a_one_access :
    assert property (!(ram_read[b] && ram_write[b]))
    else fail("read and write in one RAM cycle");

    a_no_access_in_init :
    assert property (init_busy |-> !ram_read[b])
    else fail("RAM read during initialization");
  end

  // REPORTS
  a_err_code :
  assert property (err_valid |-> err_code == ERR_SPAD_DED)
  else fail("report code is not SPAD_DED");

  a_err_known :
  assert property (!$isunknown({err_valid, err_extra}))
  else fail("unknown report");

  a_extra_with_report :
  assert property (!err_valid |-> err_extra == '0)
  else fail("extra count without a report");

  a_ce_known :
  assert property (!$isunknown(spad_ce))
  else fail("unknown correction count");

  a_ce_bound :
  assert property (spad_ce <= 5'(SPAD_BANKS))
  else fail("correction count above the bank count");

endmodule

bind jnp_spad jnp_spad_sva #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_REQ  (NUM_REQ)
) u_spad_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_busy     (init_busy),
    .init_done     (csr.spad_init_done),
    .port_valid    (port_valid),
    .port_ready    (port_ready),
    .port_write    (port_write),
    .port_addr     (port_addr),
    .port_wdata    (port_wdata),
    .port_wmask    (port_wmask),
    .rsp_valid     (rsp_valid_q),
    .rsp_error     (rsp_error_q),
    .bank_req      (bank_req),
    .bank_grant    (bank_grant),
    .ram_read      (ram_read),
    .ram_write     (ram_write),
    .scrub_request (scrub_request),
    .scrub_grant   (scrub_grant),
    .scrub_run     (scrub_run),
    .scrub_pending (scrub_pending),
    .scrub_interval(csr.scrub_interval),
    .err_valid     (err.valid),
    .err_code      (err.code),
    .err_extra     (err.extra),
    .spad_ce       (stats.spad_ce)
);
