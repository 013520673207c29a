// Read walk, word buffer and element unpacking of one elementwise operand.
module jnp_vpu_operand
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic begin_layer,

    // LAYER
    input prec_e                    prec,
    input logic  [SPAD_WADDR_W-1:0] base,                 // word address
    input logic  [SPAD_WADDR_W-1:0] pixel_words,          // words per pixel
    input logic  [       DIM_W-1:0] in_h,
    input logic  [       DIM_W-1:0] in_w,
    input logic  [  WINDOW_IDX_W:0] windows,
    input logic  [             6:0] last_window_channels,

    // SCRATCHPAD READS
    output logic                    req_valid,
    output logic [SPAD_WADDR_W-1:0] req_addr,
    input  logic                    req_grant,
    input  logic                    rsp_valid,
    input  logic [ SPAD_WORD_W-1:0] rsp_data,

    // ELEMENTS OF ONE CHUNK OF 16 CHANNELS
    input  logic [          1:0]                  chunk,        // chunk within the window
    input  logic                                  chunk_last,   // last chunk of the window
    input  logic                                  last_window,
    output logic                                  chunk_ready,
    input  logic                                  chunk_take,
    output logic [LANES_OUT-1:0][OUT_VALUE_W-1:0] elements
);

  localparam int FIFO_IDX_W = $clog2(OPERAND_FIFO_DEPTH);
  localparam int FIFO_COUNT_W = FIFO_IDX_W + 1;

  // WORDS PER WINDOW
  logic [2:0] elem_log2;
  logic [3:0] full_words;
  logic [3:0] last_words;

  assign elem_log2  = elems_log2(prec);
  assign full_words = 4'(7'(WINDOW_CHANNELS) >> elem_log2);
  assign last_words = 4'((last_window_channels + (7'd1 << elem_log2) - 1'b1) >> elem_log2);

  // READ WALK
  // Windows of 64 channels outermost, then pixels, then the words of the window.
  logic                    walking;
  logic [  WINDOW_IDX_W:0] walk_window;
  logic [       DIM_W-1:0] walk_y;
  logic [       DIM_W-1:0] walk_x;
  logic [             3:0] walk_word;
  logic [             3:0] walk_words;
  logic [SPAD_WADDR_W-1:0] walk_addr;
  logic [SPAD_WADDR_W-1:0] segment_addr;
  logic [SPAD_WADDR_W-1:0] window_addr;
  logic [SPAD_WADDR_W-1:0] next_segment_addr;
  logic [SPAD_WADDR_W-1:0] next_window_addr;
  logic [FIFO_COUNT_W-1:0] reserved;
  logic [             1:0] pop_count;
  logic                    granted;

  assign walk_words        = walk_window + 1'b1 == windows ? last_words : full_words;
  assign next_segment_addr = segment_addr + pixel_words;
  assign next_window_addr  = window_addr + SPAD_WADDR_W'(full_words);
  assign req_valid         = walking && reserved != FIFO_COUNT_W'(OPERAND_FIFO_DEPTH);
  assign req_addr          = walk_addr;
  assign granted           = req_valid && req_grant;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      walking <= 1'b0;
    end else if (begin_layer) begin
      walking <= 1'b1;
    end else if (granted && walk_word + 1'b1 == walk_words && walk_x + 1'b1 == in_w &&
                 walk_y + 1'b1 == in_h && walk_window + 1'b1 == windows) begin
      walking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_layer) begin
      walk_window  <= '0;
      walk_y       <= '0;
      walk_x       <= '0;
      walk_word    <= '0;
      walk_addr    <= base;
      segment_addr <= base;
      window_addr  <= base;
    end else if (granted) begin
      if (walk_word + 1'b1 != walk_words) begin
        walk_word <= walk_word + 1'b1;
        walk_addr <= walk_addr + 1'b1;
      end else begin
        walk_word <= '0;
        if (walk_x + 1'b1 != in_w || walk_y + 1'b1 != in_h) begin
          if (walk_x + 1'b1 != in_w) begin
            walk_x <= walk_x + 1'b1;
          end else begin
            walk_x <= '0;
            walk_y <= walk_y + 1'b1;
          end
          segment_addr <= next_segment_addr;
          walk_addr    <= next_segment_addr;
        end else begin
          walk_x       <= '0;
          walk_y       <= '0;
          walk_window  <= walk_window + 1'b1;
          window_addr  <= next_window_addr;
          segment_addr <= next_window_addr;
          walk_addr    <= next_window_addr;
        end
      end
    end
  end

  // Words are reserved when requested, so a response always finds room.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) reserved <= '0;
    else reserved <= reserved + FIFO_COUNT_W'(granted) - FIFO_COUNT_W'(pop_count);
  end

  // WORD BUFFER
  logic [ SPAD_WORD_W-1:0] fifo_mem  [OPERAND_FIFO_DEPTH];
  logic [  FIFO_IDX_W-1:0] write_ptr;
  logic [  FIFO_IDX_W-1:0] read_ptr;
  logic [FIFO_COUNT_W-1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (rsp_valid) write_ptr <= write_ptr + 1'b1;
      read_ptr <= read_ptr + FIFO_IDX_W'(pop_count);
      count    <= count + FIFO_COUNT_W'(rsp_valid) - FIFO_COUNT_W'(pop_count);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) fifo_mem[write_ptr] <= rsp_data;
  end

  // CHUNK WORDS
  // An INT4 word holds two chunks, an INT8 word one, and an INT16 chunk spans two words
  // unless the window ends after the first.
  logic [            1:0] chunk_words;
  logic [            3:0] window_words;
  logic [SPAD_WORD_W-1:0] head;
  logic [SPAD_WORD_W-1:0] head_next;

  assign window_words = last_window ? last_words : full_words;
  assign chunk_words  = prec == PREC_INT16 && 4'({chunk, 1'b1}) < window_words ? 2'd2 : 2'd1;

  assign chunk_ready  = count >= FIFO_COUNT_W'(chunk_words);

  always_comb begin
    pop_count = '0;
    if (chunk_take) begin
      if (prec == PREC_INT4) pop_count = (chunk[0] || chunk_last) ? 2'd1 : 2'd0;
      else pop_count = chunk_words;
    end
  end

  assign head      = fifo_mem[read_ptr];
  assign head_next = fifo_mem[read_ptr+1'b1];

  // ELEMENT UNPACKING
  always_comb begin
    for (int l = 0; l < LANES_OUT; l++) begin
      case (prec)
        PREC_INT4: elements[l] = OUT_VALUE_W'($signed(head[4*(16*chunk[0]+l)+:4]));
        PREC_INT8: elements[l] = OUT_VALUE_W'($signed(head[8*l+:8]));
        default:   elements[l] = l < 8 ? head[16*(l%8)+:16] : head_next[16*(l%8)+:16];
      endcase
    end
  end

endmodule
