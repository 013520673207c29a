// Vector post-processor: requantization, activation, elementwise add and output write-back.
module jnp_vpu
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          jnp_ctl_if.vpu     ctl,
          jnp_out_if.vpu     in,
          jnp_bias_if.vpu    bias,
          jnp_spad_if.client spad_rd,
          jnp_spad_if.client spad_wr
);

  typedef enum logic [1:0] {
    STATE_IDLE   = 2'd0,
    STATE_SETUP  = 2'd1,
    STATE_RUN    = 2'd2,
    STATE_FINISH = 2'd3
  } state_e;

  // LAYER CONTROL
  // After the last word is written, the layer waits for a parameter read that was already
  // offered to the scratchpad, because a request is never withdrawn.
  state_e    state;
  out_beat_t beat;
  logic      take;
  logic      begin_layer;
  logic      layer_done;
  logic      running;
  logic      last_taken;
  logic      read_quiet;
  logic      finished;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) state <= STATE_IDLE;
    else begin
      case (state)
        STATE_IDLE:  if (ctl.start) state <= STATE_SETUP;
        STATE_SETUP: state <= STATE_RUN;
        STATE_RUN:   if (layer_done) state <= STATE_FINISH;
        default:     if (read_quiet) state <= STATE_IDLE;
      endcase
    end
  end

  assign begin_layer = state == STATE_SETUP;
  assign running     = state == STATE_RUN && !ctl.flush;
  assign finished    = state == STATE_FINISH && read_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) ctl.done <= 1'b0;
    else ctl.done <= finished;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush || begin_layer) last_taken <= 1'b0;
    else if (take && beat.layer_last) last_taken <= 1'b1;
  end

  // LAYER CONSTANTS
  // The configuration holds from start to done, so these are simply registered every cycle
  // and are valid from the setup cycle on.
  logic                     eltwise;
  logic                     bias_en;
  logic                     relu_en;
  logic                     table_en;
  prec_e                    act_prec;
  prec_e                    second_prec;
  prec_e                    out_prec;
  logic  [       DIM_W-1:0] out_c;
  logic  [       DIM_W-1:0] out_w;
  logic  [       DIM_W-1:0] in_h;
  logic  [       DIM_W-1:0] in_w;
  logic  [SPAD_WADDR_W-1:0] out_words;
  logic  [SPAD_WADDR_W-1:0] act_words;
  logic  [SPAD_WADDR_W-1:0] second_words;
  logic  [SPAD_WADDR_W-1:0] out_base;
  logic  [SPAD_WADDR_W-1:0] act_base;
  logic  [SPAD_WADDR_W-1:0] second_base;
  logic  [SPAD_WADDR_W-1:0] quant_base;
  logic  [SPAD_WADDR_W-1:0] table_base;
  logic  [  WINDOW_IDX_W:0] windows;
  logic  [             6:0] last_window_channels;

  always_ff @(posedge clk) begin
    eltwise              <= ctl.cfg.layer_type == LAYER_ELTWISE;
    bias_en              <= ctl.cfg.bias_en;
    relu_en              <= ctl.cfg.relu_en;
    table_en             <= ctl.cfg.table_en;
    act_prec             <= ctl.cfg.act_prec;
    second_prec          <= ctl.cfg.wgt_prec;
    out_prec             <= ctl.cfg.out_prec;
    out_c                <= ctl.cfg.out_c;
    out_w                <= ctl.cfg.out_w;
    in_h                 <= ctl.cfg.in_h;
    in_w                 <= ctl.cfg.in_w;
    out_words            <= words_per_group(ctl.cfg.out_c, ctl.cfg.out_prec);
    act_words            <= words_per_group(ctl.cfg.in_c, ctl.cfg.act_prec);
    second_words         <= words_per_group(ctl.cfg.in_c, ctl.cfg.wgt_prec);
    out_base             <= ctl.cfg.out_base[SPAD_ADDR_W-1:4];
    act_base             <= ctl.cfg.act_base[SPAD_ADDR_W-1:4];
    second_base          <= ctl.cfg.wgt_base[SPAD_ADDR_W-1:4];
    quant_base           <= ctl.cfg.quant_base[SPAD_ADDR_W-1:4];
    table_base           <= ctl.cfg.table_base[SPAD_ADDR_W-1:4];
    windows              <= (WINDOW_IDX_W + 1)'(({1'b0, ctl.cfg.out_c} + 17'd63) >> 6);
    last_window_channels <= ctl.cfg.out_c[5:0] == '0 ? 7'd64 : {1'b0, ctl.cfg.out_c[5:0]};
  end

  // READ PORT
  // Parameter reads go first. The port stays with a source whose request waits for
  // req_ready, so the request holds until it is accepted.
  logic                          param_req_valid;
  logic       [SPAD_WADDR_W-1:0] param_req_addr;
  logic                          elt_req_valid;
  logic       [SPAD_WADDR_W-1:0] elt_req_addr;
  logic                          elt_req_second;
  logic                          rd_held;
  logic                          rd_held_eltwise;
  logic                          rd_pick_eltwise;
  logic                          rd_accept;
  read_dest_e                    rd_dest;

  // FLUSHED READ
  // A flush never withdraws a read that waits for req_ready. The request is offered again
  // from its registered copy until it is accepted, and its data is dropped.
  logic                          rd_flushed;
  logic       [SPAD_WADDR_W-1:0] rd_offer_addr;

  assign rd_flushed = ctl.flush && rd_held;

  always_ff @(posedge clk) begin
    rd_offer_addr <= spad_rd.req_addr;
  end

  assign rd_pick_eltwise = rd_held ? rd_held_eltwise : !param_req_valid;

  assign spad_rd.req_valid = rst_n &&
      (rd_flushed || (!ctl.flush && (rd_pick_eltwise ? elt_req_valid : param_req_valid)));
  assign spad_rd.req_write = 1'b0;
  assign spad_rd.req_addr = rd_flushed ? rd_offer_addr :
      rd_pick_eltwise ? elt_req_addr : param_req_addr;
  assign spad_rd.req_wdata = '0;
  assign spad_rd.req_wmask = '0;
  assign rd_accept = spad_rd.req_valid && spad_rd.req_ready;

  always_comb begin
    if (!rd_pick_eltwise) rd_dest = READ_PARAM;
    else if (elt_req_second) rd_dest = READ_SECOND;
    else rd_dest = READ_ACT;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_held         <= 1'b0;
      rd_held_eltwise <= 1'b0;
    end else begin
      rd_held         <= spad_rd.req_valid && !spad_rd.req_ready;
      rd_held_eltwise <= rd_pick_eltwise;
    end
  end

  // READ RESPONSES
  // Responses return in order a fixed time after acceptance, so the destination of each
  // read travels down a matching delay line. Clearing the line drops late responses.
  logic       [SPAD_RD_LATENCY-1:0] rsp_pending;
  read_dest_e                       rsp_dest    [SPAD_RD_LATENCY];
  logic                             layer_clear;
  logic                             rsp_arrives;

  assign layer_clear = ctl.flush || finished;
  assign read_quiet  = !spad_rd.req_valid && rsp_pending == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || layer_clear) rsp_pending <= '0;
    else rsp_pending <= {rsp_pending[SPAD_RD_LATENCY-2:0], rd_accept};
  end

  always_ff @(posedge clk) begin
    rsp_dest[0] <= rd_dest;
    for (int i = 1; i < SPAD_RD_LATENCY; i++) rsp_dest[i] <= rsp_dest[i-1];
  end

  assign rsp_arrives = rsp_pending[SPAD_RD_LATENCY-1];

  // PARAMETERS AND TABLE
  logic                                    lookup_valid;
  logic         [         DIM_W-1:0]       lookup_c0;
  logic                                    lookup_hit;
  logic                                    table_loaded;
  logic                                    advance;
  quant_param_t [     LANES_OUT-1:0]       lane_param;
  logic         [TABLE_SEGMENTS-1:1][31:0] breakpoints;
  logic         [TABLE_SEGMENTS-1:0][15:0] slopes;
  logic         [TABLE_SEGMENTS-1:0][31:0] offsets;

  jnp_vpu_param u_param (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (layer_clear),
      .begin_layer         (begin_layer),
      .issue_en            (running && !last_taken),
      .hold                (rd_held && !rd_held_eltwise),
      .table_en            (table_en),
      .windows             (windows),
      .last_window_channels(last_window_channels),
      .quant_base          (quant_base),
      .table_base          (table_base),
      .lookup_valid        (lookup_valid),
      .lookup_c0           (lookup_c0),
      .lookup_hit          (lookup_hit),
      .table_loaded        (table_loaded),
      .lookup_take         (take),
      .lane_param          (lane_param),
      .breakpoints         (breakpoints),
      .slopes              (slopes),
      .offsets             (offsets),
      .req_valid           (param_req_valid),
      .req_addr            (param_req_addr),
      .req_grant           (rd_accept && !rd_pick_eltwise),
      .rsp_valid           (rsp_arrives && rsp_dest[SPAD_RD_LATENCY-1] == READ_PARAM),
      .rsp_data            (spad_rd.rsp_rdata),
      .fwd_valid           (bias.valid),
      .fwd                 (bias.fwd)
  );

  // ELEMENTWISE OPERANDS
  logic      elt_beat_valid;
  out_beat_t elt_beat;
  logic      elt_busy;

  jnp_vpu_eltwise u_eltwise (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (layer_clear),
      .begin_layer         (begin_layer && eltwise),
      .act_prec            (act_prec),
      .second_prec         (second_prec),
      .act_base            (act_base),
      .second_base         (second_base),
      .act_words           (act_words),
      .second_words        (second_words),
      .in_h                (in_h),
      .in_w                (in_w),
      .windows             (windows),
      .last_window_channels(last_window_channels),
      .req_valid           (elt_req_valid),
      .req_addr            (elt_req_addr),
      .req_second          (elt_req_second),
      .req_grant           (rd_accept && rd_pick_eltwise),
      .rsp_act_valid       (rsp_arrives && rsp_dest[SPAD_RD_LATENCY-1] == READ_ACT),
      .rsp_second_valid    (rsp_arrives && rsp_dest[SPAD_RD_LATENCY-1] == READ_SECOND),
      .rsp_data            (spad_rd.rsp_rdata),
      .beat_valid          (elt_beat_valid),
      .beat                (elt_beat),
      .beat_ready          (take),
      .busy                (elt_busy)
  );

  // BEAT INTAKE
  logic beat_valid;
  logic beat_ok;

  assign beat_valid   = eltwise ? elt_beat_valid : in.valid;
  assign beat         = eltwise ? elt_beat : in.beat;
  assign lookup_valid = running && beat_valid;
  assign lookup_c0    = beat.c0;
  assign beat_ok      = running && advance && table_loaded && lookup_hit;
  assign take         = beat_valid && beat_ok;
  assign in.ready     = rst_n && beat_ok && !eltwise;

  // LANES
  logic                                        res_valid;
  logic       [LANES_OUT-1:0][OUT_VALUE_W-1:0] res_value;
  pack_meta_t                                  res_meta;
  logic                                        datapath_busy;
  logic                                        write_busy;

  jnp_vpu_datapath u_datapath (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl.flush),
      .advance    (advance),
      .bias_en    (bias_en),
      .relu_en    (relu_en),
      .table_en   (table_en),
      .out_prec   (out_prec),
      .out_c      (out_c),
      .out_w      (out_w),
      .out_words  (out_words),
      .out_base   (out_base),
      .breakpoints(breakpoints),
      .slopes     (slopes),
      .offsets    (offsets),
      .take       (take),
      .beat       (beat),
      .lane_param (lane_param),
      .res_valid  (res_valid),
      .res_value  (res_value),
      .res_meta   (res_meta),
      .busy       (datapath_busy)
  );

  // WRITE-BACK
  logic write_req_valid;

  jnp_vpu_write u_write (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl.flush),
      .flush     (ctl.flush),
      .out_prec  (out_prec),
      .res_valid (res_valid),
      .res_value (res_value),
      .res_meta  (res_meta),
      .advance   (advance),
      .req_valid (write_req_valid),
      .req_addr  (spad_wr.req_addr),
      .req_wdata (spad_wr.req_wdata),
      .req_wmask (spad_wr.req_wmask),
      .req_ready (spad_wr.req_ready),
      .layer_done(layer_done),
      .busy      (write_busy)
  );

  assign spad_wr.req_valid = rst_n && write_req_valid;
  assign spad_wr.req_write = 1'b1;

  // IDLE
  always_ff @(posedge clk) begin
    if (!rst_n) ctl.vpu_idle <= 1'b1;
    else
      ctl.vpu_idle <= state == STATE_IDLE && !ctl.start && !datapath_busy && !write_busy &&
        !elt_busy && !(rd_flushed && !spad_rd.req_ready);
  end

endmodule
