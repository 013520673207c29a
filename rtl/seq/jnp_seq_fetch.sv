// Fetches operand words in order, inserting zero words, and widens them for the recoder.
module jnp_seq_fetch
  import jnp_pkg::*;
  import jnp_feed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // WORD REQUESTS
    input  logic       item_valid,
    output logic       item_ready,
    input  feed_item_t item,

    jnp_spad_if.client spad,
    jnp_word_if.src    out,

    output logic idle
);

  localparam int PTR_W = $clog2(FETCH_DEPTH);

  typedef struct packed {
    logic       fetch;
    prec_e      prec;
    logic [1:0] widen;
    logic [1:0] part;
    word_meta_t meta;
  } slot_t;

  // RESERVED SLOTS
  slot_t                     slot_mem                               [FETCH_DEPTH];
  logic  [  SPAD_WORD_W-1:0] data_mem                               [FETCH_DEPTH];
  logic  [        PTR_W-1:0] slot_wr;
  logic  [        PTR_W-1:0] slot_rd;
  logic  [FETCH_COUNT_W-1:0] slot_count;
  logic  [        PTR_W-1:0] data_wr;
  logic  [        PTR_W-1:0] data_rd;
  logic  [FETCH_COUNT_W-1:0] data_count;
  logic  [FETCH_COUNT_W-1:0] in_flight;
  logic                      live;
  logic                      held;  // request offered and not taken
  logic  [ SPAD_WADDR_W-1:0] held_addr;
  logic                      has_room;
  logic                      take;
  logic                      pop;
  logic                      fetched;
  slot_t                     head;

  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // A slot is reserved when the word is first offered, so read data always has a place
  // to land although the scratchpad cannot be stalled. The scratchpad's grant therefore
  // reaches only the held request and the count in flight, and neither the item queue nor
  // the slots. An offer that is not taken is held and offered again, and the next word
  // waits behind it. A held request stays offered until it is taken, also after a flush has
  // emptied the item queue, because a port must not withdraw a request. Its data is dropped
  // like any other in flight.
  assign has_room = slot_count < FETCH_COUNT_W'(FETCH_DEPTH) && live;
  assign spad.req_valid = held || item_valid && item.fetch && has_room;
  assign spad.req_write = 1'b0;
  assign spad.req_addr = held ? held_addr : item.addr;
  assign spad.req_wdata = '0;
  assign spad.req_wmask = '0;
  assign item_ready = has_room && (!item.fetch || !held);
  assign take = item_valid && item_ready;
  assign fetched = spad.rsp_valid && !flush;

  assign head = slot_mem[slot_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) held <= 1'b0;
    else held <= spad.req_valid && !spad.req_ready;
  end

  always_ff @(posedge clk) begin
    if (!held) held_addr <= item.addr;
  end

  // The free slot at the write pointer takes the item in every cycle with room, so the
  // slot enables come from flops. Only the pointer waits for the take.
  always_ff @(posedge clk) begin
    if (has_room) begin
      slot_mem[slot_wr] <= '{
          fetch: item.fetch,
          prec: item.prec,
          widen: item.widen,
          part: item.part,
          meta: item.meta
      };
    end
    if (fetched) data_mem[data_wr] <= spad.rsp_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_wr <= '0;
      slot_rd <= '0;
      slot_count <= '0;
      data_wr <= '0;
      data_rd <= '0;
      data_count <= '0;
    end else begin
      if (take) slot_wr <= slot_wr + 1'b1;
      if (pop) slot_rd <= slot_rd + 1'b1;
      slot_count <= slot_count + FETCH_COUNT_W'(take) - FETCH_COUNT_W'(pop);
      if (fetched) data_wr <= data_wr + 1'b1;
      if (pop && head.fetch) data_rd <= data_rd + 1'b1;
      data_count <= data_count + FETCH_COUNT_W'(fetched) - FETCH_COUNT_W'(pop && head.fetch);
    end
  end

  // Reads accepted before a flush still return, and are dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= '0;
    else
      in_flight <= in_flight + FETCH_COUNT_W'(spad.req_valid && spad.req_ready)
                      - FETCH_COUNT_W'(spad.rsp_valid);
  end

  // WIDENING
  function automatic logic [SPAD_WORD_W-1:0] widen(input logic [SPAD_WORD_W-1:0] data,
                                                   input prec_e prec, input logic [1:0] ratio,
                                                   input logic [1:0] part);
    logic [SPAD_WORD_W-1:0] wide;
    wide = data;
    if (prec == PREC_INT4 && ratio == 2'd1) begin
      for (int e = 0; e < 16; e++) wide[e*8+:8] = 8'($signed(data[(int'(part[0])*16+e)*4+:4]));
    end else if (prec == PREC_INT4 && ratio == 2'd2) begin
      for (int e = 0; e < 8; e++) wide[e*16+:16] = 16'($signed(data[(int'(part)*8+e)*4+:4]));
    end else if (prec == PREC_INT8 && ratio == 2'd1) begin
      for (int e = 0; e < 8; e++) wide[e*16+:16] = 16'($signed(data[(int'(part[0])*8+e)*8+:8]));
    end
    return wide;
  endfunction

  function automatic prec_e widened(input prec_e prec, input logic [1:0] ratio);
    return prec_e'(2'(prec) + ratio);
  endfunction

  // OUTPUT BUFFER
  // Two words are read through a 2:1 mux rather than held in one output register, so the
  // ready from the recoder moves only the read pointer and the count. It reaches neither the
  // word enables nor the pop, which keeps the ready chain of the distribution network short.
  typedef struct packed {
    logic [SPAD_WORD_W-1:0] data;
    prec_e                  prec;
    word_meta_t             meta;
  } out_word_t;

  out_word_t       out_mem   [2];
  logic            out_wr;
  logic            out_rd;
  logic      [1:0] out_count;
  logic            out_pop;

  assign pop = slot_count != '0 && (!head.fetch || data_count != '0) && out_count != 2'd2 && !flush;
  assign out_pop = out.valid && out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_wr <= 1'b0;
      out_rd <= 1'b0;
      out_count <= '0;
    end else begin
      if (pop) out_wr <= !out_wr;
      if (out_pop) out_rd <= !out_rd;
      out_count <= out_count + 2'(pop) - 2'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_mem[out_wr] <= '{
          data: head.fetch ? widen(data_mem[data_rd], head.prec, head.widen, head.part) : '0,
          prec: widened(head.prec, head.widen),
          meta: head.meta
      };
    end
  end

  assign out.valid = out_count != '0;
  assign out.data = out_mem[out_rd].data;
  assign out.prec = out_mem[out_rd].prec;
  assign out.meta = out_mem[out_rd].meta;

  assign idle = slot_count == '0 && in_flight == '0 && out_count == '0 && !held;

endmodule
