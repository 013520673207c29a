// Load writer: realigns reorder-buffer beats into scratchpad word pairs.
module jnp_dma_ld
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int CREDITS = 4,
    parameter int PORT_DEPTH = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               drain,
    input  logic                               beat_valid,
    input  logic              [AXI_DATA_W-1:0] beat_data,
    input  logic                               beat_ok,
    input  beat_info_t                         beat_info,
    output logic                               beat_release,
    output logic                               done_valid,
    input  logic                               done_ready,
    output logic              [           3:0] done_tag,
           jnp_spad_if.client                  spad_wr0,
           jnp_spad_if.client                  spad_wr1,
    output logic                               idle
);

  localparam int LAND_W = AXI_DATA_W + 1 + $bits(beat_info_t);

  typedef struct packed {
    logic [SPAD_WADDR_W-1:0]    addr;
    logic [SPAD_WORD_W-1:0]     data;
    logic [SPAD_WORD_BYTES-1:0] mask;
    logic                       marker;  // last word pair of a transfer
  } word_t;

  // LANDING
  logic                        land_valid;
  logic                        land_pop;
  logic       [AXI_DATA_W-1:0] land_data;
  logic                        land_ok;
  beat_info_t                  land_info;

  jnp_fifo #(
      .WIDTH(LAND_W),
      .DEPTH(CREDITS)
  ) u_land (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (beat_valid),
      .in_ready (),
      .in_data  ({beat_data, beat_ok, beat_info}),
      .out_valid(land_valid),
      .out_ready(land_pop),
      .out_data ({land_data, land_ok, land_info}),
      .count    ()
  );

  assign beat_release = land_valid && land_pop;

  // REALIGN
  logic                  align_ready;
  logic                  out_valid;
  logic                  out_ready;
  logic [AXI_DATA_W-1:0] out_data;
  logic [AXI_STRB_W-1:0] out_mask;
  logic [   CHUNK_W-1:0] out_addr;
  logic                  out_tail;
  logic [           4:0] out_user;
  logic                  marker;
  logic                  align_busy;

  // Drained beats are discarded here, so only words already queued for the ports still land.
  assign land_pop = drain || align_ready;

  jnp_dma_align #(
      .ADDR_W(CHUNK_W),
      .USER_W(5)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .purge       (drain),
      .in_valid    (land_valid),
      .in_ready    (align_ready),
      .in_data     (land_data),
      .in_ok       ({AXI_STRB_W{land_ok}}),
      .in_row_first(land_info.row_first),
      .in_row_last (land_info.row_last),
      .in_align    (land_info.align),
      .in_base     (land_info.chunk),
      .in_user     ({land_info.xfer_last, land_info.tag}),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_data    (out_data),
      .out_mask    (out_mask),
      .out_addr    (out_addr),
      .out_tail    (out_tail),
      .out_user    (out_user),
      .busy        (align_busy)
  );

  // PORT QUEUES
  // Even words always go to port 0 and odd words to port 1, which keeps two writes to one word
  // in order.
  logic  port0_ready;
  logic  port1_ready;
  logic  tags_ready;
  word_t word0_in;
  word_t word1_in;
  word_t word0;
  word_t word1;
  logic  word0_valid;
  logic  word1_valid;
  logic  word0_pop;
  logic  word1_pop;

  assign marker = out_tail && out_user[4];
  assign out_ready = port0_ready && port1_ready && (tags_ready || !marker);

  always_comb begin
    word0_in.addr   = {out_addr, 1'b0};
    word0_in.data   = out_data[SPAD_WORD_W-1:0];
    word0_in.mask   = out_mask[SPAD_WORD_BYTES-1:0];
    word0_in.marker = marker;
    word1_in.addr   = {out_addr, 1'b1};
    word1_in.data   = out_data[AXI_DATA_W-1:SPAD_WORD_W];
    word1_in.mask   = out_mask[AXI_STRB_W-1:SPAD_WORD_BYTES];
    word1_in.marker = marker;
  end

  jnp_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(PORT_DEPTH)
  ) u_port0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_valid && out_ready),
      .in_ready (port0_ready),
      .in_data  (word0_in),
      .out_valid(word0_valid),
      .out_ready(word0_pop),
      .out_data (word0),
      .count    ()
  );

  jnp_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(PORT_DEPTH)
  ) u_port1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_valid && out_ready),
      .in_ready (port1_ready),
      .in_data  (word1_in),
      .out_valid(word1_valid),
      .out_ready(word1_pop),
      .out_data (word1),
      .count    ()
  );

  // SCRATCHPAD WRITES
  // A word with no byte to write leaves its queue without a request.
  assign spad_wr0.req_valid = word0_valid && |word0.mask;
  assign spad_wr0.req_write = 1'b1;
  assign spad_wr0.req_addr = word0.addr;
  assign spad_wr0.req_wdata = word0.data;
  assign spad_wr0.req_wmask = word0.mask;
  assign word0_pop = word0_valid && (spad_wr0.req_ready || ~|word0.mask);

  assign spad_wr1.req_valid = word1_valid && |word1.mask;
  assign spad_wr1.req_write = 1'b1;
  assign spad_wr1.req_addr = word1.addr;
  assign spad_wr1.req_wdata = word1.data;
  assign spad_wr1.req_wmask = word1.mask;
  assign word1_pop = word1_valid && (spad_wr1.req_ready || ~|word1.mask);

  // TRANSFER DONE
  // A transfer is done once both ports have passed its last word pair.
  logic [2:0] passed0;
  logic [2:0] passed1;
  logic       tag_valid;
  logic       done;

  jnp_fifo #(
      .WIDTH(4),
      .DEPTH(PORT_DEPTH)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_valid && out_ready && marker),
      .in_ready (tags_ready),
      .in_data  (out_user[3:0]),
      .out_valid(tag_valid),
      .out_ready(done),
      .out_data (done_tag),
      .count    ()
  );

  assign done_valid = tag_valid && passed0 != '0 && passed1 != '0;
  assign done = done_valid && done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed0 <= '0;
      passed1 <= '0;
    end else begin
      passed0 <= passed0 + 3'(word0_pop && word0.marker) - 3'(done);
      passed1 <= passed1 + 3'(word1_pop && word1.marker) - 3'(done);
    end
  end

  assign idle = !land_valid && !align_busy && !word0_valid && !word1_valid && !tag_valid;

endmodule
