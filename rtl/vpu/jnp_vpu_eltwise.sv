// Elementwise add of two scratchpad tensors into output beats.
module jnp_vpu_eltwise
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic begin_layer,

    // LAYER
    input prec_e                    act_prec,
    input prec_e                    second_prec,
    input logic  [SPAD_WADDR_W-1:0] act_base,
    input logic  [SPAD_WADDR_W-1:0] second_base,
    input logic  [SPAD_WADDR_W-1:0] act_words,            // words per pixel
    input logic  [SPAD_WADDR_W-1:0] second_words,
    input logic  [       DIM_W-1:0] in_h,
    input logic  [       DIM_W-1:0] in_w,
    input logic  [  WINDOW_IDX_W:0] windows,
    input logic  [             6:0] last_window_channels,

    // SCRATCHPAD READS
    output logic [READ_PORTS-1:0]                   act_req_valid,
    output logic [READ_PORTS-1:0][SPAD_WADDR_W-1:0] act_req_addr,
    output logic [READ_PORTS-1:0][ SPAD_BANK_W-1:0] act_req_bank,
    output logic [READ_PORTS-1:0][  SLOT_IDX_W-1:0] act_req_slot,
    input  logic [READ_PORTS-1:0]                   act_req_take,
    input  logic [READ_PORTS-1:0]                   act_rsp_valid,
    output logic [READ_PORTS-1:0]                   second_req_valid,
    output logic [READ_PORTS-1:0][SPAD_WADDR_W-1:0] second_req_addr,
    output logic [READ_PORTS-1:0][ SPAD_BANK_W-1:0] second_req_bank,
    output logic [READ_PORTS-1:0][  SLOT_IDX_W-1:0] second_req_slot,
    input  logic [READ_PORTS-1:0]                   second_req_take,
    input  logic [READ_PORTS-1:0]                   second_rsp_valid,
    input  logic [READ_PORTS-1:0][  SLOT_IDX_W-1:0] rsp_slot,
    input  logic [READ_PORTS-1:0][ SPAD_WORD_W-1:0] rsp_data,
    output logic [SPAD_BANKS-1:0]                   soon_banks,        // read three cycles on

    // BEATS OUT
    output logic      beat_valid,
    output out_beat_t beat,
    input  logic      beat_ready,
    output logic      busy
);

  // OPERANDS
  logic                                   act_chunk_ready;
  logic [ LANES_OUT-1:0][OUT_VALUE_W-1:0] act_elements;
  logic                                   second_chunk_ready;
  logic [ LANES_OUT-1:0][OUT_VALUE_W-1:0] second_elements;
  logic [           1:0]                  chunk;
  logic                                   chunk_last;
  logic                                   last_window;
  logic                                   take;
  logic [SPAD_BANKS-1:0]                  act_soon_banks;
  logic [SPAD_BANKS-1:0]                  second_soon_banks;

  jnp_vpu_operand u_act (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .begin_layer         (begin_layer),
      .prec                (act_prec),
      .base                (act_base),
      .pixel_words         (act_words),
      .in_h                (in_h),
      .in_w                (in_w),
      .windows             (windows),
      .last_window_channels(last_window_channels),
      .req_valid           (act_req_valid),
      .req_addr            (act_req_addr),
      .req_bank            (act_req_bank),
      .req_slot            (act_req_slot),
      .req_take            (act_req_take),
      .soon_banks          (act_soon_banks),
      .rsp_valid           (act_rsp_valid),
      .rsp_slot            (rsp_slot),
      .rsp_data            (rsp_data),
      .chunk               (chunk),
      .chunk_last          (chunk_last),
      .last_window         (last_window),
      .chunk_ready         (act_chunk_ready),
      .chunk_take          (take),
      .elements            (act_elements)
  );

  jnp_vpu_operand u_second (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (clear),
      .begin_layer         (begin_layer),
      .prec                (second_prec),
      .base                (second_base),
      .pixel_words         (second_words),
      .in_h                (in_h),
      .in_w                (in_w),
      .windows             (windows),
      .last_window_channels(last_window_channels),
      .req_valid           (second_req_valid),
      .req_addr            (second_req_addr),
      .req_bank            (second_req_bank),
      .req_slot            (second_req_slot),
      .req_take            (second_req_take),
      .soon_banks          (second_soon_banks),
      .rsp_valid           (second_rsp_valid),
      .rsp_slot            (rsp_slot),
      .rsp_data            (rsp_data),
      .chunk               (chunk),
      .chunk_last          (chunk_last),
      .last_window         (last_window),
      .chunk_ready         (second_chunk_ready),
      .chunk_take          (take),
      .elements            (second_elements)
  );

  assign soon_banks = act_soon_banks | second_soon_banks;

  // CHUNK WALK
  // Same order as the reads: windows, pixels, chunks of 16 channels.
  logic [WINDOW_IDX_W:0] beat_window;
  logic [     DIM_W-1:0] beat_y;
  logic [     DIM_W-1:0] beat_x;
  logic [           6:0] window_channels;
  logic [           2:0] window_chunks;
  logic                  pixel_last;
  logic                  running;
  logic                  out_free;

  assign last_window     = beat_window + 1'b1 == windows;
  assign window_channels = last_window ? last_window_channels : 7'(WINDOW_CHANNELS);
  assign window_chunks   = 3'((window_channels + 7'd15) >> 4);
  assign chunk_last      = 3'(chunk) + 1'b1 == window_chunks;
  assign pixel_last      = beat_x + 1'b1 == in_w && beat_y + 1'b1 == in_h;
  assign out_free        = !beat_valid || beat_ready;
  assign take            = running && out_free && act_chunk_ready && second_chunk_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      running <= 1'b0;
    end else if (begin_layer) begin
      running <= 1'b1;
    end else if (take && chunk_last && pixel_last && last_window) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (begin_layer) begin
      beat_window <= '0;
      beat_y      <= '0;
      beat_x      <= '0;
      chunk       <= '0;
    end else if (take) begin
      if (!chunk_last) begin
        chunk <= chunk + 1'b1;
      end else begin
        chunk <= '0;
        if (!pixel_last) begin
          if (beat_x + 1'b1 != in_w) begin
            beat_x <= beat_x + 1'b1;
          end else begin
            beat_x <= '0;
            beat_y <= beat_y + 1'b1;
          end
        end else begin
          beat_x      <= '0;
          beat_y      <= '0;
          beat_window <= beat_window + 1'b1;
        end
      end
    end
  end

  // BEAT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) beat_valid <= 1'b0;
    else if (out_free) beat_valid <= take;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int l = 0; l < LANES_OUT; l++) begin
        beat.values[l] <= ACC_W'($signed(act_elements[l])) + ACC_W'($signed(second_elements[l]));
        beat.lane_valid[l] <= 7'({chunk, 4'(l)}) < window_channels;
      end
      beat.y          <= beat_y;
      beat.x          <= beat_x;
      beat.c0         <= {beat_window[WINDOW_IDX_W-1:0], chunk, 4'd0};
      beat.tile_first <= 1'b0;
      beat.tile_last  <= 1'b0;
      beat.layer_last <= chunk_last && pixel_last && last_window;
    end
  end

  assign busy = running || beat_valid;

endmodule
