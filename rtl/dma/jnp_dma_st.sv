// Store reader: reads rows from the scratchpad ahead and realigns them into W beats.
module jnp_dma_st
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int CREDITS = 8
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
           jnp_spad_if.client                  spad_rd,
    output logic                               wbeat_valid,
    input  logic                               wbeat_ready,
    output logic              [AXI_DATA_W-1:0] wbeat_data,
    output logic              [AXI_STRB_W-1:0] wbeat_strb,
    output logic                               idle
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);

  typedef struct packed {
    logic   odd;
    logic   row_first;
    logic   row_last;
    align_t align;
  } side_t;

  // ROW IN PROGRESS
  logic                      active;
  logic   [SPAD_WADDR_W-1:0] word_addr;
  logic   [ ROW_WORDS_W-1:0] left_m1;
  logic                      first;
  align_t                    align;
  logic   [    CREDIT_W-1:0] outstanding;
  logic                      request;
  logic                      land_pop;
  logic                      land_valid;
  side_t                     side_in;

  assign request = active && !drain && (!spad_rd.req_valid || spad_rd.req_ready) &&
      outstanding < CREDIT_W'(CREDITS);
  assign plan_ready = !drain && (!active || (request && left_m1 == '0));

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      active <= 1'b0;
    end else if (plan_valid && plan_ready) begin
      active <= 1'b1;
    end else if (request && left_m1 == '0) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid && plan_ready) begin
      word_addr <= plan.spad_addr[SPAD_ADDR_W-1:4];
      left_m1 <= plan.words_m1;
      first <= 1'b1;
      align <= plan.align;
    end else if (request) begin
      word_addr <= word_addr + 1'b1;
      left_m1 <= left_m1 - 1'b1;
      first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(request) - CREDIT_W'(land_valid && land_pop);
    end
  end

  // SCRATCHPAD READS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spad_rd.req_valid <= 1'b0;
    end else if (request) begin
      spad_rd.req_valid <= 1'b1;
    end else if (spad_rd.req_ready) begin
      spad_rd.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request) spad_rd.req_addr <= word_addr;
  end

  assign spad_rd.req_write = 1'b0;
  assign spad_rd.req_wdata = '0;
  assign spad_rd.req_wmask = '0;

  always_comb begin
    side_in.odd = word_addr[0];
    side_in.row_first = first;
    side_in.row_last = left_m1 == '0;
    side_in.align = align;
  end

  // RESPONSES
  // Words come back in order after a fixed latency with no backpressure, and the credits
  // guarantee room for every one of them.
  side_t                   side;
  logic                    side_valid;
  logic  [SPAD_WORD_W-1:0] land_word;
  logic                    land_error;
  side_t                   land_side;

  jnp_fifo #(
      .WIDTH($bits(side_t)),
      .DEPTH(CREDITS)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (request),
      .in_ready (),
      .in_data  (side_in),
      .out_valid(side_valid),
      .out_ready(spad_rd.rsp_valid),
      .out_data (side),
      .count    ()
  );

  jnp_fifo #(
      .WIDTH(SPAD_WORD_W + 1 + $bits(side_t)),
      .DEPTH(CREDITS)
  ) u_land (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (spad_rd.rsp_valid),
      .in_ready (),
      .in_data  ({spad_rd.rsp_rdata, spad_rd.rsp_error, side}),
      .out_valid(land_valid),
      .out_ready(land_pop),
      .out_data ({land_word, land_error, land_side}),
      .count    ()
  );

  // CHUNK ASSEMBLY
  // An even word waits for its odd neighbour unless it ends the row.
  logic                   low_valid;
  logic [SPAD_WORD_W-1:0] low_word;
  logic                   low_ok;
  logic                   low_first;
  logic                   complete;
  logic                   align_ready;
  logic                   align_busy;

  assign complete = land_side.odd || land_side.row_last;
  assign land_pop = drain || !complete || align_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || drain) begin
      low_valid <= 1'b0;
    end else if (land_valid && land_pop) begin
      low_valid <= !complete;
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid && !complete) begin
      low_word <= land_word;
      low_ok <= !land_error;
      low_first <= land_side.row_first;
    end
  end

  // REALIGN
  logic [AXI_DATA_W-1:0] chunk_data;
  logic [AXI_STRB_W-1:0] chunk_ok;
  logic                  chunk_first;

  always_comb begin
    if (land_side.odd) begin
      chunk_data = {land_word, low_word};
      chunk_ok = {{SPAD_WORD_BYTES{!land_error}}, {SPAD_WORD_BYTES{low_ok}}};
      chunk_first = land_side.row_first || (low_valid && low_first);
    end else begin
      chunk_data = {land_word, land_word};
      chunk_ok = {{SPAD_WORD_BYTES{1'b1}}, {SPAD_WORD_BYTES{!land_error}}};
      chunk_first = land_side.row_first;
    end
  end

  jnp_dma_align #(
      .ADDR_W(1),
      .USER_W(1)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .purge       (drain),
      .in_valid    (land_valid && complete),
      .in_ready    (align_ready),
      .in_data     (chunk_data),
      .in_ok       (chunk_ok),
      .in_row_first(chunk_first),
      .in_row_last (land_side.row_last),
      .in_align    (land_side.align),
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

  assign idle = !active && !spad_rd.req_valid && !side_valid && !land_valid && !low_valid &&
      !align_busy;

endmodule
