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

    // SCRATCHPAD READS, THE TWO OLDEST FIRST
    output logic [READ_PORTS-1:0]                   req_valid,
    output logic [READ_PORTS-1:0][SPAD_WADDR_W-1:0] req_addr,
    output logic [READ_PORTS-1:0][ SPAD_BANK_W-1:0] req_bank,
    output logic [READ_PORTS-1:0][  SLOT_IDX_W-1:0] req_slot,
    input  logic [READ_PORTS-1:0]                   req_take,   // the second only with the first
    output logic [SPAD_BANKS-1:0]                   soon_banks, // read three cycles on

    // RESPONSES, ONE A READ PORT
    input logic [READ_PORTS-1:0]                  rsp_valid,
    input logic [READ_PORTS-1:0][ SLOT_IDX_W-1:0] rsp_slot,
    input logic [READ_PORTS-1:0][SPAD_WORD_W-1:0] rsp_data,

    // ELEMENTS OF ONE CHUNK OF 16 CHANNELS
    input  logic [          1:0]                  chunk,        // chunk within the window
    input  logic                                  chunk_last,   // last chunk of the window
    input  logic                                  last_window,
    output logic                                  chunk_ready,
    input  logic                                  chunk_take,
    output logic [LANES_OUT-1:0][OUT_VALUE_W-1:0] elements
);

  localparam int RESERVED_W = SLOT_IDX_W + 1;
  localparam int QUEUE_IDX_W = $clog2(ADDR_QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_IDX_W + 1;

  // WORDS PER WINDOW
  logic [2:0] elem_log2;
  logic [3:0] full_words;
  logic [3:0] last_words;

  assign elem_log2  = elems_log2(prec);
  assign full_words = 4'(7'(WINDOW_CHANNELS) >> elem_log2);
  assign last_words = 4'((last_window_channels + (7'd1 << elem_log2) - 1'b1) >> elem_log2);

  // READ WALK
  // Windows of 64 channels outermost, then pixels, then the words of the window.
  logic                     walking;
  logic [   WINDOW_IDX_W:0] walk_window;
  logic [        DIM_W-1:0] walk_y;
  logic [        DIM_W-1:0] walk_x;
  logic [              3:0] walk_word;
  logic [              3:0] walk_words;
  logic [ SPAD_WADDR_W-1:0] walk_addr;
  logic [ SPAD_WADDR_W-1:0] segment_addr;
  logic [ SPAD_WADDR_W-1:0] window_addr;
  logic [ SPAD_WADDR_W-1:0] next_segment_addr;
  logic [ SPAD_WADDR_W-1:0] next_window_addr;
  logic [   RESERVED_W-1:0] reserved;
  logic [              1:0] pop_count;
  logic                     granted;  // the walk hands one address to the queue
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign walk_words = walk_window + 1'b1 == windows ? last_words : full_words;
  assign next_segment_addr = segment_addr + pixel_words;
  assign next_window_addr = window_addr + SPAD_WADDR_W'(full_words);
  assign granted = walking && reserved != RESERVED_W'(OPERAND_SLOTS) &&
      queue_count != QUEUE_COUNT_W'(ADDR_QUEUE_DEPTH);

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

  // BANKS READ SOON
  // A write accepted now takes its bank's RAM cycle three cycles later, and an operand read
  // offered then has lost its port cycle for good. That read is nearly always the second or
  // third word past the queue head of the cycle before, so the writes are steered off both
  // banks. The offsets are small, which leaves one add of the walk address in the stage.
  logic signed [QUEUE_COUNT_W:0] soon_step[SOON_WORDS];

  always_comb begin
    for (int k = 0; k < SOON_WORDS; k++) begin
      soon_step[k] = (QUEUE_COUNT_W + 1)'(SOON_FIRST + k) - (QUEUE_COUNT_W + 1)'(queue_count);
    end
  end

  always_ff @(posedge clk) begin
    soon_banks <= '0;
    if (rst_n && !clear && walking) begin
      for (int k = 0; k < SOON_WORDS; k++) begin
        soon_banks[spad_bank(walk_addr+SPAD_WADDR_W'(soon_step[k]))] <= 1'b1;
      end
    end
  end

  // A slot is reserved when the walk makes its address, so a response always finds it free.
  logic [SLOT_IDX_W-1:0] alloc_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reserved   <= '0;
      alloc_slot <= '0;
    end else begin
      reserved <= reserved + RESERVED_W'(granted) - RESERVED_W'(pop_count);
      if (granted) alloc_slot <= alloc_slot + 1'b1;
    end
  end

  // ADDRESS QUEUE
  // The read ports take up to two addresses a cycle, so an operand that lost a bank
  // conflict can catch up while the other operand waits for its words.
  logic [SPAD_WADDR_W-1:0] queue_addr[ADDR_QUEUE_DEPTH];
  logic [SPAD_BANK_W-1:0] queue_bank[ADDR_QUEUE_DEPTH];
  logic [SLOT_IDX_W-1:0] queue_slot[ADDR_QUEUE_DEPTH];
  logic [QUEUE_IDX_W-1:0] queue_head;
  logic [QUEUE_IDX_W-1:0] queue_tail;

  // The takes arrive last in the cycle, after the read picks, so the head and the count are
  // formed for every number of takes ahead and only selected by the takes.
  logic [QUEUE_COUNT_W-1:0] count_after[READ_PORTS+1];
  logic [QUEUE_IDX_W-1:0] head_after[READ_PORTS+1];

  always_comb begin
    for (int t = 0; t <= READ_PORTS; t++) begin
      count_after[t] = queue_count + QUEUE_COUNT_W'(granted) - QUEUE_COUNT_W'(t);
      head_after[t]  = queue_head + QUEUE_IDX_W'(t);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (granted) queue_tail <= queue_tail + 1'b1;
      case (req_take)
        2'b00: begin
          queue_head  <= head_after[0];
          queue_count <= count_after[0];
        end
        2'b11: begin
          queue_head  <= head_after[2];
          queue_count <= count_after[2];
        end
        default: begin
          queue_head  <= head_after[1];
          queue_count <= count_after[1];
        end
      endcase
    end
  end

  // The bank of every queued address is stored with it, which keeps the bank hash off the
  // read picks.
  always_ff @(posedge clk) begin
    if (granted) begin
      queue_addr[queue_tail] <= walk_addr;
      queue_bank[queue_tail] <= spad_bank(walk_addr);
      queue_slot[queue_tail] <= alloc_slot;
    end
  end

  always_comb begin
    for (int i = 0; i < READ_PORTS; i++) begin
      req_valid[i] = queue_count > QUEUE_COUNT_W'(i);
      req_addr[i]  = queue_addr[queue_head+QUEUE_IDX_W'(i)];
      req_bank[i]  = queue_bank[queue_head+QUEUE_IDX_W'(i)];
      req_slot[i]  = queue_slot[queue_head+QUEUE_IDX_W'(i)];
    end
  end

  // WORD SLOTS
  logic [SPAD_WORD_W-1:0] slot_word[OPERAND_SLOTS];
  logic [OPERAND_SLOTS-1:0] slot_full;
  logic [SLOT_IDX_W-1:0] read_slot;
  logic [SLOT_IDX_W-1:0] next_slot;

  assign next_slot = read_slot + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_slot <= '0;
      slot_full <= '0;
    end else begin
      read_slot <= read_slot + SLOT_IDX_W'(pop_count);
      for (int p = 0; p < READ_PORTS; p++) begin
        if (rsp_valid[p]) slot_full[rsp_slot[p]] <= 1'b1;
      end
      if (pop_count != '0) slot_full[read_slot] <= 1'b0;
      if (pop_count == 2'd2) slot_full[next_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < READ_PORTS; p++) begin
      if (rsp_valid[p]) slot_word[rsp_slot[p]] <= rsp_data[p];
    end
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

  assign chunk_ready  = slot_full[read_slot] && (chunk_words == 2'd1 || slot_full[next_slot]);

  always_comb begin
    pop_count = '0;
    if (chunk_take) begin
      if (prec == PREC_INT4) pop_count = (chunk[0] || chunk_last) ? 2'd1 : 2'd0;
      else pop_count = chunk_words;
    end
  end

  assign head      = slot_word[read_slot];
  assign head_next = slot_word[next_slot];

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
