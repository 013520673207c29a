// Assertions on the vector post-processor.
module jnp_vpu_sva
  import jnp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input logic                            flush,
    input logic                            done,
    input logic                            idle,
    input prec_e                           out_prec,
    input logic      [          DIM_W-1:0] out_c,
    input logic                            in_valid,
    input logic                            in_ready,
    input out_beat_t                       in_beat,
    input logic                            rd_req_valid,
    input logic                            rd_req_ready,
    input logic                            rd_req_write,
    input logic      [   SPAD_WADDR_W-1:0] rd_req_addr,
    input logic                            rd_rsp_valid,
    input logic                            rd_rsp_expected,
    input logic                            wr_req_valid,
    input logic                            wr_req_ready,
    input logic                            wr_req_write,
    input logic      [   SPAD_WADDR_W-1:0] wr_req_addr,
    input logic      [    SPAD_WORD_W-1:0] wr_req_wdata,
    input logic      [SPAD_WORD_BYTES-1:0] wr_req_wmask,

    // INTERNAL
    input logic       take,
    input logic       lookup_hit,
    input logic       table_loaded,
    input logic       param_response,
    input logic       fetch_busy,
    input logic [6:0] fetch_issued,
    input logic [6:0] fetch_received,
    input logic [3:0] act_reserved,
    input logic [3:0] act_count,
    input logic       act_response,
    input logic [3:0] second_reserved,
    input logic [3:0] second_count,
    input logic       second_response,
    input logic       chunk_take,
    input logic       act_chunk_ready,
    input logic       second_chunk_ready
);

  localparam int OPERAND_DEPTH = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic void fail(input string message);
    jnp_sva_pkg::failures++;
    $error("%m: %s", message);
  endfunction

  // HANDSHAKES
  // The accumulator unit may withdraw a beat when flushed. Scratchpad requests are never
  // withdrawn.
  a_in_held :
  assert property (in_valid && !in_ready |=> in_valid || flush)
  else fail("beat offer withdrawn before ready");
  a_in_stable :
  assert property (in_valid && !in_ready |=> $stable(in_beat) || flush)
  else fail("beat changed while waiting for ready");
  a_rd_held :
  assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid)
  else fail("read request withdrawn before ready");
  a_rd_stable :
  assert property (rd_req_valid && !rd_req_ready |=> $stable({rd_req_write, rd_req_addr}))
  else fail("read request changed while waiting for ready");
  a_wr_held :
  assert property (wr_req_valid && !wr_req_ready |=> wr_req_valid)
  else fail("write request withdrawn before ready");
  a_wr_stable :
  assert property (wr_req_valid && !wr_req_ready |=> $stable(
      {wr_req_write, wr_req_addr, wr_req_wdata, wr_req_wmask}
  ))
  else fail("write request changed while waiting for ready");

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !in_ready && !rd_req_valid && !wr_req_valid)
  else fail("port active in reset");
  a_read_port_reads :
  assert property (rd_req_valid |-> !rd_req_write)
  else fail("write on the read port");
  a_write_port_writes :
  assert property (wr_req_valid |-> wr_req_write)
  else fail("read on the write port");
  a_write_has_bytes :
  assert property (wr_req_valid |-> wr_req_wmask != '0)
  else fail("write without bytes");
  a_response_on_time :
  assert property (rd_rsp_expected |-> rd_rsp_valid)
  else fail("read response missing at the expected cycle");

  // FLUSH
  logic flushing;

  always_ff @(posedge clk) begin
    if (!rst_n) flushing <= 1'b0;
    else if (flush) flushing <= 1'b1;
    else if (idle) flushing <= 1'b0;
  end

  // Only a request offered before the flush may still be offered until it is accepted.
  a_no_write_after_flush :
  assert property ((flush || flushing) && wr_req_valid |-> $past(wr_req_valid && !wr_req_ready))
  else fail("new write request between flush and idle");
  a_no_read_after_flush :
  assert property ((flush || flushing) && rd_req_valid |-> $past(rd_req_valid && !rd_req_ready))
  else fail("new read request between flush and idle");
  a_idle_quiet :
  assert property (idle |-> !wr_req_valid && !rd_req_valid && !in_ready)
  else fail("port active while idle");

  // DONE
  logic layer_open;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) layer_open <= 1'b0;
    else if (start) layer_open <= 1'b1;
    else if (done) layer_open <= 1'b0;
  end

  a_done_in_layer :
  assert property (done |-> layer_open)
  else fail("done outside a layer");
  a_done_pulse :
  assert property (done |=> !done)
  else fail("done longer than one cycle");

  // BEAT SHAPE
  // The packer places a beat in at most two words and the parameter lookup in one group
  // of 16 channels.
  function automatic int top_lane(input logic [DRAIN_LANES-1:0] lanes);
    int top;
    top = -1;
    for (int l = 0; l < DRAIN_LANES; l++) if (lanes[l]) top = l;
    return top;
  endfunction

  a_beat_in_group :
  assert property (in_valid && in_beat.lane_valid != '0 |-> int'(in_beat.c0[3:0]) + top_lane(
      in_beat.lane_valid
  ) < 16)
  else fail("beat crosses a group of 16 channels");
  a_beat_in_channels :
  assert property (in_valid && in_beat.lane_valid != '0 |-> int'(in_beat.c0) + top_lane(
      in_beat.lane_valid
  ) < int'(out_c))
  else fail("valid lane past OUT_C");
  a_beat_even_start :
  assert property (in_valid && out_prec == PREC_INT4 |-> !in_beat.c0[0])
  else fail("INT4 beat starts at an odd channel");
  a_beat_two_words :
  assert property (in_valid && out_prec == PREC_INT16 |-> int'(in_beat.c0[2:0]) + top_lane(
      in_beat.lane_valid
  ) < 16)
  else fail("INT16 beat spans more than two words");

  // PARAMETERS
  a_take_hits :
  assert property (take |-> lookup_hit && table_loaded)
  else fail("beat taken without its parameters");
  a_param_response_expected :
  assert property (param_response |-> fetch_busy || !table_loaded)
  else fail("parameter response outside a fetch");
  a_fetch_order :
  assert property (fetch_busy |-> fetch_received <= fetch_issued)
  else fail("more parameter responses than reads");

  // OPERAND BUFFERS
  // Words are reserved at the request, so a buffer never holds more than it reserved.
  a_act_reserved :
  assert property (act_reserved <= 4'(OPERAND_DEPTH) && act_count <= act_reserved)
  else fail("activation buffer over its reservation");
  a_second_reserved :
  assert property (second_reserved <= 4'(OPERAND_DEPTH) && second_count <= second_reserved)
  else fail("second operand buffer over its reservation");
  a_act_room :
  assert property (act_response |-> act_count < 4'(OPERAND_DEPTH))
  else fail("activation word without room");
  a_second_room :
  assert property (second_response |-> second_count < 4'(OPERAND_DEPTH))
  else fail("second operand word without room");
  a_chunk_ready :
  assert property (chunk_take |-> act_chunk_ready && second_chunk_ready)
  else fail("chunk taken before its words arrived");

endmodule

bind jnp_vpu jnp_vpu_sva u_vpu_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (ctl.start),
    .flush             (ctl.flush),
    .done              (ctl.done),
    .idle              (ctl.vpu_idle),
    .out_prec          (ctl.cfg.out_prec),
    .out_c             (ctl.cfg.out_c),
    .in_valid          (in.valid),
    .in_ready          (in.ready),
    .in_beat           (in.beat),
    .rd_req_valid      (spad_rd.req_valid),
    .rd_req_ready      (spad_rd.req_ready),
    .rd_req_write      (spad_rd.req_write),
    .rd_req_addr       (spad_rd.req_addr),
    .rd_rsp_valid      (spad_rd.rsp_valid),
    .rd_rsp_expected   (rsp_arrives),
    .wr_req_valid      (spad_wr.req_valid),
    .wr_req_ready      (spad_wr.req_ready),
    .wr_req_write      (spad_wr.req_write),
    .wr_req_addr       (spad_wr.req_addr),
    .wr_req_wdata      (spad_wr.req_wdata),
    .wr_req_wmask      (spad_wr.req_wmask),
    .take              (take),
    .lookup_hit        (lookup_hit),
    .table_loaded      (table_loaded),
    .param_response    (u_param.rsp_valid),
    .fetch_busy        (u_param.fetch_busy),
    .fetch_issued      (u_param.fetch_issued),
    .fetch_received    (u_param.fetch_received),
    .act_reserved      (u_eltwise.u_act.reserved),
    .act_count         (u_eltwise.u_act.count),
    .act_response      (u_eltwise.u_act.rsp_valid),
    .second_reserved   (u_eltwise.u_second.reserved),
    .second_count      (u_eltwise.u_second.count),
    .second_response   (u_eltwise.u_second.rsp_valid),
    .chunk_take        (u_eltwise.take),
    .act_chunk_ready   (u_eltwise.act_chunk_ready),
    .second_chunk_ready(u_eltwise.second_chunk_ready)
);
