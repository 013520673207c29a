// Access pipeline of one scratchpad bank, from arbitration to the checked word.
module jnp_spad_bank
  import jnp_pkg::*;
#(
    parameter int NUM_REQ   = 8,
    parameter int NUM_FIXED = 2,
    parameter int REQ_W     = $clog2(NUM_REQ)
) (
    input logic clk,
    input logic rst_n,

    // REQUESTS, already steered to this bank, the last one from the scrubber
    input  logic [NUM_REQ-1:0]                      req_valid,
    input  logic [NUM_REQ-1:0]                      req_write,
    input  logic [NUM_REQ-1:0]                      req_urgent,
    input  logic [NUM_REQ-1:0][   SPAD_WADDR_W-1:0] req_addr,
    input  logic [NUM_REQ-1:0][    SPAD_WORD_W-1:0] req_wdata,
    input  logic [NUM_REQ-1:0][SPAD_WORD_BYTES-1:0] req_wmask,
    output logic [NUM_REQ-1:0]                      grant,

    // INITIALIZATION
    input logic                  init_busy,
    input logic [SPAD_ROW_W-1:0] init_row,

    // RAM
    output logic                   ram_read,
    output logic                   ram_write,
    output logic [ SPAD_ROW_W-1:0] ram_addr,
    output logic [SPAD_CODE_W-1:0] ram_wdata,
    input  logic [SPAD_CODE_W-1:0] ram_rdata,

    // RESULT, four cycles after acceptance
    output logic                    rsp_valid,
    output logic [       REQ_W-1:0] rsp_port,
    output logic [ SPAD_WORD_W-1:0] rsp_rdata,
    output logic                    rsp_error,
    output logic                    corrected,
    output logic                    ded_valid,
    output logic [SPAD_WADDR_W-1:0] ded_waddr
);

  localparam logic [REQ_W-1:0] SCRUB = REQ_W'(NUM_REQ - 1);

  typedef struct packed {
    logic [REQ_W-1:0]           port;
    logic                       write;
    logic                       full;   // write of all 16 bytes, no read needed
    logic [SPAD_WADDR_W-1:0]    waddr;
    logic [SPAD_WORD_W-1:0]     wdata;
    logic [SPAD_WORD_BYTES-1:0] wmask;
  } op_t;

  // ARBITRATION
  logic [    NUM_REQ-1:0] req_full;
  logic [    NUM_REQ-1:0] needs_read;
  logic                   slot_busy;
  op_t                    granted;

  // PIPELINE
  logic                   a_valid;  // RAM read issued
  logic                   b_valid;  // RAM word out
  logic                   c_valid;  // decode
  logic                   d_valid;  // result and write-back
  op_t                    a_op;
  op_t                    b_op;
  op_t                    c_op;
  op_t                    d_op;
  logic [SPAD_CODE_W-1:0] c_code;

  // DECODE AND FORWARD
  logic [SPAD_WORD_W-1:0] dec_data;
  logic                   dec_corrected;
  logic                   dec_uncorrectable;
  logic                   dec_poisoned;
  logic                   fwd_now;
  logic                   fwd_last;
  logic [SPAD_WORD_W-1:0] d_data;
  logic                   d_corrected;
  logic                   d_ded;  // double-bit error, not yet poisoned
  logic                   d_poisoned;

  // WRITE-BACK
  logic                   d_read;
  logic                   d_partial;
  logic                   d_scrub;
  logic                   d_bad;
  logic                   wr_en;
  logic                   wr_poison;
  logic [SPAD_WORD_W-1:0] wr_data;
  logic [SPAD_WORD_W-1:0] enc_data;
  logic                   enc_poison;
  logic                   e_valid;  // write-back of the last cycle
  logic [ SPAD_ROW_W-1:0] e_row;
  logic [SPAD_WORD_W-1:0] e_data;
  logic                   e_poisoned;

  // ARBITRATION
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    assign req_full[r] = req_write[r] && &req_wmask[r];
  end

  assign needs_read = ~req_full;

  // The RAM cycle after the op now in stage C is taken by its write-back, so an op that reads
  // cannot start this cycle.
  assign slot_busy  = c_valid && (c_op.write || c_op.port == SCRUB);

  jnp_spad_arb #(
      .NUM_REQ  (NUM_REQ),
      .NUM_FIXED(NUM_FIXED)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req_valid),
      .needs_read(needs_read),
      .urgent    (req_urgent),
      .slot_busy (slot_busy),
      .grant     (grant)
  );

  always_comb begin
    granted = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (grant[r]) begin
        granted.port |= REQ_W'(r);
        granted.write |= req_write[r];
        granted.full |= req_full[r];
        granted.waddr |= req_addr[r];
        granted.wdata |= req_wdata[r];
        granted.wmask |= req_wmask[r];
      end
    end
  end

  // PIPELINE VALIDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      a_valid <= |grant;
      b_valid <= a_valid;
      c_valid <= b_valid;
      d_valid <= c_valid;
    end
  end

  // PIPELINE DATA
  always_ff @(posedge clk) begin
    if (|grant) a_op <= granted;
    if (a_valid) b_op <= a_op;
    if (b_valid) begin
      c_op   <= b_op;
      c_code <= ram_rdata;
    end
    if (c_valid) begin
      d_op        <= c_op;
      d_data      <= fwd_now ? wr_data : fwd_last ? e_data : dec_data;
      d_poisoned  <= fwd_now ? wr_poison : fwd_last ? e_poisoned : dec_poisoned;
      d_ded       <= !(fwd_now || fwd_last) && dec_uncorrectable && !dec_poisoned;
      d_corrected <= !(fwd_now || fwd_last) && dec_corrected;
    end
  end

  // DECODE
  jnp_secded137_dec u_dec (
      .code         (c_code),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable),
      .poisoned     (dec_poisoned)
  );

  // FORWARDING
  // Stage C read the RAM before the writes of the two ops ahead of it landed, so it takes
  // their words instead, the younger first.
  assign fwd_now = wr_en && spad_row(d_op.waddr) == spad_row(c_op.waddr);
  assign fwd_last = e_valid && e_row == spad_row(c_op.waddr);

  // WRITE-BACK
  assign d_scrub = d_op.port == SCRUB;
  assign d_read = !d_op.write && !d_scrub;
  assign d_partial = d_op.write && !d_op.full;
  assign d_bad = d_ded || d_poisoned;

  // A partial write into an uncorrectable word is dropped, so the word is never given fresh
  // check bits over bad data. Every write lands four cycles after its acceptance, so a client
  // write taken after a scrub read overwrites the scrub write-back and needs no cancel.
  assign wr_en = d_valid && (d_op.full || (d_partial && !d_bad) ||
                             (d_scrub && (d_corrected || d_ded)));
  assign wr_poison = d_scrub && d_ded;

  for (genvar k = 0; k < SPAD_WORD_BYTES; k++) begin : g_merge
    assign wr_data[8*k+:8] = d_op.wmask[k] ? d_op.wdata[8*k+:8] : d_data[8*k+:8];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      e_row      <= spad_row(d_op.waddr);
      e_data     <= wr_data;
      e_poisoned <= wr_poison;
    end
  end

  // RAM PORT
  assign enc_data   = init_busy ? '0 : wr_data;
  assign enc_poison = !init_busy && wr_poison;

  jnp_secded137_enc u_enc (
      .data  (enc_data),
      .poison(enc_poison),
      .code  (ram_wdata)
  );

  assign ram_read  = a_valid && !(a_op.write && a_op.full);
  assign ram_write = init_busy || wr_en;

  always_comb begin
    if (init_busy) begin
      ram_addr = init_row;
    end else if (wr_en) begin
      ram_addr = spad_row(d_op.waddr);
    end else begin
      ram_addr = spad_row(a_op.waddr);
    end
  end

  // RESULT
  assign rsp_valid = d_valid && d_read;
  assign rsp_port  = d_op.port;
  assign rsp_rdata = d_data;
  assign rsp_error = d_bad;
  assign corrected = d_valid && !(d_op.write && d_op.full) && d_corrected;
  assign ded_valid = d_valid && ((!d_scrub && !d_op.full && d_bad) || (d_scrub && d_ded));
  assign ded_waddr = d_op.waddr;

endmodule
