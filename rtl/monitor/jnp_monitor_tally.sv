// Zero-slice tally of one port's word stream per operand, closed at the last word of every super-tile.
module jnp_monitor_tally
  import jnp_pkg::*;
  import jnp_monitor_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,       // layer start or flush
    input  logic               take,
    input  logic               count,       // the word belongs to the first pass of its super-tile
    input  logic               operand,
    input  logic   [LANES-1:0] zero_map,
    input  logic               super_end,   // last word of the super-tile on this port
    output logic               head_valid,
    input  logic               head_pop,
    output tally_t             head
);

  // SLICE COUNT
  logic       counted;
  logic       closing;
  logic [5:0] counted_zeros;
  logic       counted_operand;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      counted <= 1'b0;
      closing <= 1'b0;
    end else begin
      counted <= take && count;
      closing <= take && super_end;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      counted_zeros   <= 6'($countones(zero_map));
      counted_operand <= operand;
    end
  end

  // OPEN SUPER-TILE
  // In high-first order the super-tile ends on a word of the last pass, which is not counted.
  // A port can carry both operands of a super-tile, so each has its own counts.
  tally_t open_tally;
  logic   fresh;  // the next counted word starts a super-tile
  logic   closed;  // the open counts are final in this cycle

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fresh  <= 1'b1;
      closed <= 1'b0;
    end else begin
      closed <= closing;
      if (closing) fresh <= 1'b1;
      else if (counted) fresh <= 1'b0;
    end
  end

  // The counts are added before the fresh flag picks between the sum and the first word alone,
  // so the flag stays off the 32-bit adds.
  logic [COUNT_W-1:0] first_zeros;

  assign first_zeros = COUNT_W'(counted_zeros);

  always_ff @(posedge clk) begin
    if (counted) begin
      if (fresh) open_tally <= '0;
      if (counted_operand) begin
        open_tally.wgt_words <= fresh ? COUNT_W'(1) : open_tally.wgt_words + 1'b1;
        open_tally.wgt_zeros <= fresh ? first_zeros : open_tally.wgt_zeros + first_zeros;
      end else begin
        open_tally.act_words <= fresh ? COUNT_W'(1) : open_tally.act_words + 1'b1;
        open_tally.act_zeros <= fresh ? first_zeros : open_tally.act_zeros + first_zeros;
      end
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
      .in_data  (open_tally),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    ()
  );

endmodule
