// Packing of post-processed beats into output words and their write-back.
module jnp_vpu_write
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  clear,
    input logic  flush,
    input prec_e out_prec,

    // RESULTS IN
    input  logic                                        res_valid,
    input  logic       [LANES_OUT-1:0][OUT_VALUE_W-1:0] res_value,
    input  pack_meta_t                                  res_meta,
    output logic                                        advance,

    // SCRATCHPAD WRITES
    output logic                       req_valid,
    output logic [   SPAD_WADDR_W-1:0] req_addr,
    output logic [    SPAD_WORD_W-1:0] req_wdata,
    output logic [SPAD_WORD_BYTES-1:0] req_wmask,
    input  logic                       req_ready,

    output logic layer_done,
    output logic busy
);

  typedef struct packed {
    logic [SPAD_WADDR_W-1:0] addr;
    logic [PACK_W-1:0]       data;
    logic [PACK_BYTES-1:0]   mask;
    logic                    last;
  } write_entry_t;

  // ELEMENT PLACEMENT
  logic [      PACK_W-1:0] lanes_packed;
  logic [PACK_NIBBLES-1:0] lanes_nibbles;
  logic [      PACK_W-1:0] placed_data;
  logic [PACK_NIBBLES-1:0] placed_nibbles;
  logic [PACK_NIBBLES-1:0] fill_nibbles;
  logic [PACK_NIBBLES-1:0] written_nibbles;
  logic [  PACK_BYTES-1:0] written_bytes;

  always_comb begin
    lanes_packed  = '0;
    lanes_nibbles = '0;
    for (int l = 0; l < LANES_OUT; l++) begin
      if (res_meta.lane_valid[l]) begin
        case (out_prec)
          PREC_INT4: begin
            lanes_packed[4*l+:4] = res_value[l][3:0];
            lanes_nibbles[l]     = 1'b1;
          end
          PREC_INT8: begin
            lanes_packed[8*l+:8]  = res_value[l][7:0];
            lanes_nibbles[2*l+:2] = 2'b11;
          end
          default: begin
            lanes_packed[16*l+:16] = res_value[l];
            lanes_nibbles[4*l+:4]  = 4'hf;
          end
        endcase
      end
    end
  end

  assign placed_data = lanes_packed << {res_meta.nibble_shift, 2'b00};
  assign placed_nibbles = lanes_nibbles << res_meta.nibble_shift;
  assign fill_nibbles   = res_meta.fill ?
      ({PACK_NIBBLES{1'b1}} << res_meta.fill_start) &
      ~({PACK_NIBBLES{1'b1}} << (res_meta.fill_to_second ? 7'd64 : 7'd32)) : '0;
  assign written_nibbles = placed_nibbles | fill_nibbles;

  always_comb begin
    for (int b = 0; b < PACK_BYTES; b++) begin
      written_bytes[b] = written_nibbles[2*b] || written_nibbles[2*b+1];
    end
  end

  // PACK REGISTER
  logic         pack_valid;
  write_entry_t pack_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) pack_valid <= 1'b0;
    else if (advance) pack_valid <= res_valid;
  end

  always_ff @(posedge clk) begin
    if (advance && res_valid) begin
      pack_entry.addr <= res_meta.addr;
      pack_entry.data <= placed_data;
      pack_entry.mask <= written_bytes;
      pack_entry.last <= res_meta.last;
    end
  end

  // WRITE FIFO
  // The lanes advance only while the FIFO has room for the beat in the pack register.
  // A flush empties the FIFO only once no write waits for req_ready, because an offered
  // write is never withdrawn.
  write_entry_t head;
  logic         head_valid;
  logic         push;
  logic         pop;
  logic         held;
  logic         drop;

  assign push = advance && pack_valid;
  assign drop = clear && !held;

  jnp_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(WRITE_FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (push),
      .in_ready (advance),
      .in_data  (pack_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // WORD WRITER
  // A beat with no bytes in its first word goes straight to its second word.
  logic second;
  logic low_any;
  logic high_any;
  logic on_second;
  logic needs_write;
  logic accepted;

  assign low_any = |head.mask[SPAD_WORD_BYTES-1:0];
  assign high_any = |head.mask[PACK_BYTES-1:SPAD_WORD_BYTES];
  assign on_second = second || !low_any;
  assign needs_write = on_second ? high_any : 1'b1;

  assign req_valid = head_valid && needs_write && (!flush || held);
  assign req_addr = on_second ? head.addr + 1'b1 : head.addr;
  assign req_wdata = on_second ? head.data[PACK_W-1:SPAD_WORD_W] : head.data[SPAD_WORD_W-1:0];
  assign req_wmask = on_second ? head.mask[PACK_BYTES-1:SPAD_WORD_BYTES] :
      head.mask[SPAD_WORD_BYTES-1:0];
  assign accepted = req_valid && req_ready;
  assign pop = head_valid && !flush && (needs_write ? accepted && (on_second || !high_any) : 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else held <= req_valid && !req_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      second     <= 1'b0;
      layer_done <= 1'b0;
    end else begin
      if (pop) second <= 1'b0;
      else if (accepted) second <= 1'b1;
      layer_done <= pop && head.last;
    end
  end

  assign busy = pack_valid || head_valid;

endmodule
