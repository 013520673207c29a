// Store reader: reads rows from the scratchpad ahead, a chunk a cycle, and realigns them into W beats.
module jnp_dma_st
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int CREDITS = 10  // words in flight on each read port
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               drain,
    input  logic                               plan_valid,
    output logic                               plan_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The memory side of the row goes to the burst splitter.
    input  row_plan_t                          plan,
    // verilator lint_on UNUSEDSIGNAL
           jnp_spad_if.client                  spad_rd0,
           jnp_spad_if.client                  spad_rd1,
    output logic                               wbeat_valid,
    input  logic                               wbeat_ready,
    output logic              [AXI_DATA_W-1:0] wbeat_data,
    output logic              [AXI_STRB_W-1:0] wbeat_strb,
    output logic                               idle
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int REQ_DEPTH = 2;
  localparam int SIDE_DEPTH = 2 * CREDITS;
  localparam int REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int SIDE_COUNT_W = $clog2(SIDE_DEPTH + 1);
  localparam int EVEN = 0;
  localparam int ODD = 1;

  // A chunk is the even and odd word of one 32-byte unit, or the one of them that the row covers.
  typedef struct packed {
    logic   has_even;
    logic   has_odd;
    logic   row_first;
    logic   row_last;
    align_t align;
  } side_t;

  typedef struct packed {
    logic [SPAD_WORD_W-1:0] word;
    logic                   error;
  } landed_t;

  // ROW IN PROGRESS
  logic                       active;
  logic    [SPAD_WADDR_W-1:0] word_addr;
  logic    [ ROW_WORDS_W-1:0] left_m1;
  logic                       first;
  align_t                     align;
  logic                       take_even;
  logic                       take_odd;
  logic                       chunk_last;
  logic                       words_left;
  logic    [ ROW_WORDS_W-1:0] left_next;
  logic                       issue;
  side_t                      side_in;

  // READ PORTS
  logic    [             1:0] port_room;
  logic    [ REQ_COUNT_W-1:0] req_count  [2];
  logic    [             1:0] port_push;
  logic    [             1:0] port_pop;
  logic    [             1:0] req_valid;
  logic    [             1:0] req_ready;
  logic    [SPAD_WADDR_W-1:0] req_addr   [2];
  logic    [SPAD_WADDR_W-1:0] push_addr  [2];
  logic    [    CREDIT_W-1:0] outstanding[2];
  logic    [             1:0] rsp_valid;
  landed_t                    rsp_in     [2];
  logic    [             1:0] land_valid;
  landed_t                    landed     [2];
  logic    [SIDE_COUNT_W-1:0] side_count;
  logic                       side_room;

  // The row covers the odd word of this chunk when it starts on it, and the even word unless
  // it starts on the odd one. The chunk is the last of the row when no word is left after it.
  // That flag and whether any word is left are registered with the address, because their compares
  // in the issue cycle reached the row walker's step through the plan ready and missed the clock by
  // up to 133 ps in the whole block.
  assign take_even = !word_addr[0];
  assign take_odd  = word_addr[0] || words_left;
  assign left_next = left_m1 - (take_even && take_odd ? ROW_WORDS_W'(2) : ROW_WORDS_W'(1));

  // ISSUE
  // Room comes from the queue counts, not from their readies, which carry rst_n from the port and
  // would put its late arrival in front of the address and the plan accept. In reset the queues
  // still refuse every push.
  for (genvar p = 0; p < 2; p++) begin : g_room
    assign port_room[p] = req_count[p] != REQ_COUNT_W'(REQ_DEPTH) &&
        outstanding[p] < CREDIT_W'(CREDITS);
  end

  assign side_room = side_count != SIDE_COUNT_W'(SIDE_DEPTH);

  assign issue = active && !drain && side_room && (!take_even || port_room[EVEN]) &&
      (!take_odd || port_room[ODD]);
  assign port_push = {issue && take_odd, issue && take_even};
  assign plan_ready = !drain && (!active || (issue && chunk_last));

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      active <= 1'b0;
    end else if (plan_valid && plan_ready) begin
      active <= 1'b1;
    end else if (issue && chunk_last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid && plan_ready) begin
      word_addr <= plan.spad_addr[SPAD_ADDR_W-1:4];
      left_m1 <= plan.words_m1;
      first <= 1'b1;
      align <= plan.align;
      chunk_last <= plan.spad_addr[4] ? plan.words_m1 == '0 : plan.words_m1 <= ROW_WORDS_W'(1);
      words_left <= plan.words_m1 != '0;
    end else if (issue) begin
      word_addr <= {word_addr[SPAD_WADDR_W-1:1] + 1'b1, 1'b0};
      left_m1 <= left_next;
      first <= 1'b0;
      chunk_last <= left_next <= ROW_WORDS_W'(1);
      words_left <= left_next != '0;
    end
  end

  always_comb begin
    side_in.has_even = take_even;
    side_in.has_odd = take_odd;
    side_in.row_first = first;
    side_in.row_last = chunk_last;
    side_in.align = align;
  end

  assign push_addr[EVEN] = {word_addr[SPAD_WADDR_W-1:1], 1'b0};
  assign push_addr[ODD]  = {word_addr[SPAD_WADDR_W-1:1], 1'b1};

  // REQUEST QUEUES
  // The queues are never flushed, because a request on offer must stay until it is taken.
  // Credits bound the words in flight of each port, so the landing queues never overflow.
  for (genvar p = 0; p < 2; p++) begin : g_port
    jnp_fifo #(
        .WIDTH(SPAD_WADDR_W),
        .DEPTH(REQ_DEPTH)
    ) u_req (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (port_push[p]),
        .in_ready (),
        .in_data  (push_addr[p]),
        .out_valid(req_valid[p]),
        .out_ready(req_ready[p]),
        .out_data (req_addr[p]),
        .count    (req_count[p])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding[p] <= '0;
      end else begin
        outstanding[p] <= outstanding[p] + CREDIT_W'(port_push[p]) -
            CREDIT_W'(land_valid[p] && port_pop[p]);
      end
    end

    jnp_fifo #(
        .WIDTH($bits(landed_t)),
        .DEPTH(CREDITS)
    ) u_land (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (rsp_valid[p]),
        .in_ready (),
        .in_data  (rsp_in[p]),
        .out_valid(land_valid[p]),
        .out_ready(port_pop[p]),
        .out_data (landed[p]),
        .count    ()
    );
  end

  // SCRATCHPAD PORTS
  assign spad_rd0.req_valid = req_valid[EVEN];
  assign spad_rd0.req_write = 1'b0;
  assign spad_rd0.req_addr = req_addr[EVEN];
  assign spad_rd0.req_wdata = '0;
  assign spad_rd0.req_wmask = '0;
  assign req_ready[EVEN] = spad_rd0.req_ready;
  assign rsp_valid[EVEN] = spad_rd0.rsp_valid;
  assign rsp_in[EVEN] = '{word: spad_rd0.rsp_rdata, error: spad_rd0.rsp_error};

  assign spad_rd1.req_valid = req_valid[ODD];
  assign spad_rd1.req_write = 1'b0;
  assign spad_rd1.req_addr = req_addr[ODD];
  assign spad_rd1.req_wdata = '0;
  assign spad_rd1.req_wmask = '0;
  assign req_ready[ODD] = spad_rd1.req_ready;
  assign rsp_valid[ODD] = spad_rd1.rsp_valid;
  assign rsp_in[ODD] = '{word: spad_rd1.rsp_rdata, error: spad_rd1.rsp_error};

  // CHUNK ORDER
  side_t side;
  logic  side_valid;
  logic  chunk_ready;
  logic  chunk_valid;
  logic  align_ready;
  logic  align_busy;

  jnp_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue),
      .in_ready (),
      .in_data  (side_in),
      .out_valid(side_valid),
      .out_ready(chunk_valid && chunk_ready),
      .out_data (side),
      .count    (side_count)
  );

  // CHUNK ASSEMBLY
  // While draining, chunks are taken as their words land and dropped.
  assign chunk_valid = side_valid && (!side.has_even || land_valid[EVEN]) &&
      (!side.has_odd || land_valid[ODD]);
  assign chunk_ready = drain || align_ready;
  assign port_pop = {
    chunk_valid && chunk_ready && side.has_odd, chunk_valid && chunk_ready && side.has_even
  };

  // REALIGN
  logic [AXI_DATA_W-1:0] chunk_data;
  logic [AXI_STRB_W-1:0] chunk_ok;

  always_comb begin
    if (side.has_even && side.has_odd) begin
      chunk_data = {landed[ODD].word, landed[EVEN].word};
      chunk_ok   = {{SPAD_WORD_BYTES{!landed[ODD].error}}, {SPAD_WORD_BYTES{!landed[EVEN].error}}};
    end else if (side.has_odd) begin
      chunk_data = {landed[ODD].word, landed[ODD].word};
      chunk_ok   = {{SPAD_WORD_BYTES{!landed[ODD].error}}, {SPAD_WORD_BYTES{1'b1}}};
    end else begin
      chunk_data = {landed[EVEN].word, landed[EVEN].word};
      chunk_ok   = {{SPAD_WORD_BYTES{1'b1}}, {SPAD_WORD_BYTES{!landed[EVEN].error}}};
    end
  end

  jnp_dma_align #(
      .ADDR_W(1),
      .USER_W(1)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .purge       (drain),
      .in_valid    (chunk_valid && !drain),
      .in_ready    (align_ready),
      .in_data     (chunk_data),
      .in_ok       (chunk_ok),
      .in_row_first(side.row_first),
      .in_row_last (side.row_last),
      .in_align    (side.align),
      .in_base     (1'b0),
      .in_user     (1'b0),
      .out_valid   (wbeat_valid),
      .out_ready   (wbeat_ready),
      .out_data    (wbeat_data),
      .out_mask    (wbeat_strb),
      .out_addr    (),
      .out_tail    (),
      .out_user    (),
      .busy        (align_busy)
  );

  assign idle = !active && req_valid == '0 && !side_valid && land_valid == '0 && !align_busy;

endmodule
