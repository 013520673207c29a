// Zero-slice tally of one operand stream, closed at the last word of every super-tile.
module jnp_monitor_tally
  import jnp_pkg::*;
  import jnp_monitor_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,     // layer start or flush
    input  logic             take,
    input  logic [LANES-1:0] zero_map,
    input  logic             tile_end,  // last word of an array tile
    input  logic [DIM_W-1:0] group,     // output channels of an array tile
    input  logic [DIM_W-1:0] channels,
    output logic             head_valid,
    input  logic             head_pop,
    output tally_t           head
);

  // SUPER-TILE EDGES
  // Channel groups are innermost and a super-tile spans 64 channels, so its last array tile
  // is the one that reaches a multiple of 64 or the channel count of the layer.
  logic [DIM_W-1:0] c0;
  logic [  DIM_W:0] next_c0;
  logic             layer_edge;
  logic             super_edge;

  assign next_c0 = {1'b0, c0} + {1'b0, group};
  assign layer_edge = next_c0 >= {1'b0, channels};
  assign super_edge = layer_edge || next_c0[5:0] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) c0 <= '0;
    else if (take && tile_end) c0 <= layer_edge ? '0 : next_c0[DIM_W-1:0];
  end

  // SLICE COUNT
  logic       counted;
  logic       counted_last;  // the word ended its super-tile
  logic [5:0] counted_zeros;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      counted <= 1'b0;
      counted_last <= 1'b0;
    end else begin
      counted <= take;
      counted_last <= take && tile_end && super_edge;
    end
  end

  always_ff @(posedge clk) begin
    if (take) counted_zeros <= 6'($countones(zero_map));
  end

  // OPEN SUPER-TILE
  logic [COUNT_W-1:0] open_words;
  logic [COUNT_W-1:0] open_zeros;
  logic               fresh;   // the next word starts a super-tile
  logic               closed;  // the open counts are final in this cycle

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh <= 1'b1;
      closed <= 1'b0;
    end else begin
      closed <= counted_last;
      if (counted) fresh <= counted_last;
    end
  end

  always_ff @(posedge clk) begin
    if (counted) begin
      open_words <= fresh ? COUNT_W'(1) : open_words + 1'b1;
      open_zeros <= (fresh ? '0 : open_zeros) + COUNT_W'(counted_zeros);
    end
  end

  // FINISHED SUPER-TILES
  // The tile records of the sequencer and the buffers of the distribution network keep the
  // two streams within a few tiles of each other, so the queue is not expected to fill. A
  // tally offered to a full queue is lost, and the handshake checker of the queue reports it.
  jnp_fifo #(
      .WIDTH($bits(tally_t)),
      .DEPTH(PENDING_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .in_valid (closed),
      .in_ready (),
      .in_data  ({open_words, open_zeros}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    ()
  );

endmodule
