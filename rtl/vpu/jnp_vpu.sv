// Vector post-processor: requantization, activation, pooling, elementwise add and output write-back.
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
          jnp_spad_if.client spad_rd1,
          jnp_spad_if.client spad_wr,
          jnp_spad_if.client spad_wr1
);

  typedef enum logic [1:0] {
    STATE_IDLE   = 2'd0,
    STATE_SETUP  = 2'd1,
    STATE_RUN    = 2'd2,
    STATE_FINISH = 2'd3
  } state_e;

  // LAYER CONTROL
  // After the last word is written, the layer waits for a parameter read that was already
  // offered to the scratchpad, because a request is never withdrawn, and for an open bias
  // response to send its last entry.
  state_e    state;
  out_beat_t beat;
  logic      take;
  logic      begin_layer;
  logic      layer_done;
  logic      running;
  logic      issue_en;
  logic      last_taken;
  logic      read_quiet;
  logic      bias_busy;
  logic      finished;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) state <= STATE_IDLE;
    else begin
      case (state)
        STATE_IDLE:  if (ctl.start) state <= STATE_SETUP;
        STATE_SETUP: state <= STATE_RUN;
        STATE_RUN:   if (layer_done) state <= STATE_FINISH;
        default:     if (read_quiet && !bias_busy) state <= STATE_IDLE;
      endcase
    end
  end

  assign begin_layer = state == STATE_SETUP;

  // A take or a parameter read in a flush cycle is dropped with the state it changes, so
  // neither looks at the flush, which keeps it off the picks and the lookup.
  assign running     = state == STATE_RUN;
  assign issue_en    = running && !last_taken;
  assign finished    = state == STATE_FINISH && read_quiet && !bias_busy;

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
  logic  [       DIM_W-1:0] out_h;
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
  logic                     pool_en;
  logic                     pool_max;
  logic  [             1:0] pool_size;
  logic  [             1:0] pool_stride;
  logic  [       DIM_W-1:0] pool_span_h;  // output rows past the first window
  logic  [       DIM_W-1:0] pool_span_w;
  logic  [       DIM_W-1:0] pooled_h;
  logic  [       DIM_W-1:0] pooled_w;
  logic  [ POOL_ADDR_W-1:0] pool_groups;
  logic  [ POOL_ADDR_W-1:0] pool_row_entries;

  always_ff @(posedge clk) begin
    eltwise <= ctl.cfg.layer_type == LAYER_ELTWISE;
    bias_en <= ctl.cfg.bias_en;
    relu_en <= ctl.cfg.relu_en;
    table_en <= ctl.cfg.table_en;
    act_prec <= ctl.cfg.act_prec;
    second_prec <= ctl.cfg.wgt_prec;
    out_prec <= ctl.cfg.out_prec;
    out_c <= ctl.cfg.out_c;
    out_w <= ctl.cfg.out_w;
    out_h <= ctl.cfg.out_h;
    in_h <= ctl.cfg.in_h;
    in_w <= ctl.cfg.in_w;
    out_words <= words_per_group(ctl.cfg.out_c, ctl.cfg.out_prec);
    act_words <= words_per_group(ctl.cfg.in_c, ctl.cfg.act_prec);
    second_words <= words_per_group(ctl.cfg.in_c, ctl.cfg.wgt_prec);
    out_base <= ctl.cfg.out_base[SPAD_ADDR_W-1:4];
    act_base <= ctl.cfg.act_base[SPAD_ADDR_W-1:4];
    second_base <= ctl.cfg.wgt_base[SPAD_ADDR_W-1:4];
    quant_base <= ctl.cfg.quant_base[SPAD_ADDR_W-1:4];
    table_base <= ctl.cfg.table_base[SPAD_ADDR_W-1:4];
    windows <= (WINDOW_IDX_W + 1)'(({1'b0, ctl.cfg.out_c} + 17'd63) >> 6);
    last_window_channels <= ctl.cfg.out_c[5:0] == '0 ? 7'd64 : {1'b0, ctl.cfg.out_c[5:0]};
    pool_en <= ctl.cfg.pool_mode != POOL_NONE;
    pool_max <= ctl.cfg.pool_mode == POOL_MAX;
    pool_size <= ctl.cfg.pool_size;
    pool_stride <= ctl.cfg.pool_stride;
    pool_groups <= POOL_ADDR_W'(({1'b0, ctl.cfg.out_c} + 17'd15) >> 4);
  end

  // POOLED SHAPE
  // The pooled shape is formed from the registered fields, one add a stage, because the layer
  // fields come late from the command processor. The first pooled beat comes long after.
  always_ff @(posedge clk) begin
    pool_span_h <= out_h - DIM_W'(pool_size);
    pool_span_w <= out_w - DIM_W'(pool_size);
    pooled_h <= (pool_span_h >> (pool_stride == 2'd2)) + 1'b1;
    pooled_w <= (pool_span_w >> (pool_stride == 2'd2)) + 1'b1;
    pool_row_entries <= POOL_ADDR_W'(pooled_w * pool_groups);
  end

  // READ PORTS
  logic                                      param_req_valid;
  logic [SPAD_WADDR_W-1:0]                   param_req_addr;
  logic                                      param_take;
  logic                                      param_rsp_valid;
  logic                                      bias_req_valid;
  logic [SPAD_WADDR_W-1:0]                   bias_req_addr;
  logic                                      bias_take;
  logic                                      bias_rsp_valid;
  logic [  READ_PORTS-1:0]                   act_req_valid;
  logic [  READ_PORTS-1:0][SPAD_WADDR_W-1:0] act_req_addr;
  logic [  READ_PORTS-1:0][ SPAD_BANK_W-1:0] act_req_bank;
  logic [  READ_PORTS-1:0][  SLOT_IDX_W-1:0] act_req_slot;
  logic [  READ_PORTS-1:0]                   act_take;
  logic [  READ_PORTS-1:0]                   act_rsp_valid;
  logic [  READ_PORTS-1:0]                   second_req_valid;
  logic [  READ_PORTS-1:0][SPAD_WADDR_W-1:0] second_req_addr;
  logic [  READ_PORTS-1:0][ SPAD_BANK_W-1:0] second_req_bank;
  logic [  READ_PORTS-1:0][  SLOT_IDX_W-1:0] second_req_slot;
  logic [  READ_PORTS-1:0]                   second_take;
  logic [  READ_PORTS-1:0]                   second_rsp_valid;
  logic [  READ_PORTS-1:0][  SLOT_IDX_W-1:0] rsp_slot;
  logic [  READ_PORTS-1:0][ SPAD_WORD_W-1:0] rsp_data;
  logic                                      layer_clear;
  logic                                      reads_empty;
  logic [ WRITE_PORTS-1:0]                   written_valid;
  logic [ WRITE_PORTS-1:0][ SPAD_BANK_W-1:0] written_bank;
  logic [  SPAD_BANKS-1:0]                   write_banks;
  logic [  READ_PORTS-1:0][ SPAD_BANK_W-1:0] read_bank;

  assign layer_clear = ctl.flush || finished;

  jnp_vpu_read u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (ctl.flush),
      .clear           (layer_clear),
      .written_valid   (written_valid),
      .written_bank    (written_bank),
      .write_banks     (write_banks),
      .param_valid     (param_req_valid),
      .param_addr      (param_req_addr),
      .param_take      (param_take),
      .bias_valid      (bias_req_valid),
      .bias_addr       (bias_req_addr),
      .bias_take       (bias_take),
      .act_valid       (act_req_valid),
      .act_addr        (act_req_addr),
      .act_bank        (act_req_bank),
      .act_slot        (act_req_slot),
      .act_take        (act_take),
      .second_valid    (second_req_valid),
      .second_addr     (second_req_addr),
      .second_bank     (second_req_bank),
      .second_slot     (second_req_slot),
      .second_take     (second_take),
      .param_rsp_valid (param_rsp_valid),
      .bias_rsp_valid  (bias_rsp_valid),
      .act_rsp_valid   (act_rsp_valid),
      .second_rsp_valid(second_rsp_valid),
      .rsp_slot        (rsp_slot),
      .rsp_data        (rsp_data),
      .offer_bank      (read_bank),
      .quiet           (read_quiet),
      .empty           (reads_empty),
      .port0           (spad_rd),
      .port1           (spad_rd1)
  );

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
      .issue_en            (issue_en),
      .bias_en             (bias_en),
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
      .req_grant           (param_take),
      .rsp_valid           (param_rsp_valid),
      .rsp_data            (rsp_data[0])
  );

  // BIAS RESPONSES
  // Requests are served from the scratchpad alone, never from the parameter slots, because
  // the accumulator unit may hold its beats until the response is in.
  jnp_vpu_bias u_bias (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (ctl.flush),
      .accept_en           (running),
      .windows             (windows),
      .last_window_channels(last_window_channels),
      .quant_base          (quant_base),
      .req_valid           (bias.req_valid),
      .req_window          (bias.req_window),
      .req_ready           (bias.req_ready),
      .read_valid          (bias_req_valid),
      .read_addr           (bias_req_addr),
      .read_take           (bias_take),
      .rsp_valid           (bias_rsp_valid),
      .rsp_data            (rsp_data[0]),
      .entry_valid         (bias.valid),
      .entry               (bias.fwd),
      .entry_last          (bias.last),
      .busy                (bias_busy)
  );

  // ELEMENTWISE OPERANDS
  logic                       elt_beat_valid;
  out_beat_t                  elt_beat;
  logic                       elt_busy;
  logic      [SPAD_BANKS-1:0] read_soon_banks;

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
      .act_req_valid       (act_req_valid),
      .act_req_addr        (act_req_addr),
      .act_req_bank        (act_req_bank),
      .act_req_slot        (act_req_slot),
      .act_req_take        (act_take),
      .act_rsp_valid       (act_rsp_valid),
      .second_req_valid    (second_req_valid),
      .second_req_addr     (second_req_addr),
      .second_req_bank     (second_req_bank),
      .second_req_slot     (second_req_slot),
      .second_req_take     (second_take),
      .second_rsp_valid    (second_rsp_valid),
      .rsp_slot            (rsp_slot),
      .rsp_data            (rsp_data),
      .soon_banks          (read_soon_banks),
      .beat_valid          (elt_beat_valid),
      .beat                (elt_beat),
      .beat_ready          (take),
      .busy                (elt_busy)
  );

  // BEAT INTAKE
  // Beats of the accumulator unit pass a skid buffer, so the parameter lookup and the take
  // start from flops. It takes a beat on the handshake the port shows, and a flush empties it.
  // Pooled layers hold the lanes while a beat walks its windows.
  logic      intake_ready;
  logic      intake_valid;
  out_beat_t intake_beat;
  logic      beat_valid;
  logic      beat_ok;
  logic      pool_ready;
  logic      front_advance;

  jnp_skid #(
      .WIDTH($bits(out_beat_t))
  ) u_intake (
      .clk      (clk),
      .rst_n    (rst_n && !ctl.flush),
      .in_valid (in.valid && in.ready),
      .in_ready (intake_ready),
      .in_data  (in.beat),
      .out_valid(intake_valid),
      .out_ready(take && !eltwise),
      .out_data (intake_beat)
  );

  assign in.ready      = intake_ready && running && !eltwise;
  assign front_advance = advance && (!pool_en || pool_ready);

  assign beat_valid    = eltwise ? elt_beat_valid : intake_valid;
  assign beat          = eltwise ? elt_beat : intake_beat;
  assign lookup_valid  = running && beat_valid;
  assign lookup_c0     = beat.c0;
  assign beat_ok       = running && front_advance && table_loaded && lookup_hit;
  assign take          = beat_valid && beat_ok;

  // LANES
  logic                                            res_valid;
  logic           [LANES_OUT-1:0][OUT_VALUE_W-1:0] res_value;
  pack_meta_t                                      res_meta;
  beat_position_t                                  res_position;
  logic                                            datapath_busy;
  logic                                            write_busy;

  jnp_vpu_datapath u_datapath (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl.flush),
      .advance     (front_advance),
      .relu_en     (relu_en),
      .table_en    (table_en),
      .out_prec    (out_prec),
      .out_c       (out_c),
      .out_w       (out_w),
      .out_words   (out_words),
      .out_base    (out_base),
      .breakpoints (breakpoints),
      .slopes      (slopes),
      .offsets     (offsets),
      .take        (take),
      .beat        (beat),
      .lane_param  (lane_param),
      .res_valid   (res_valid),
      .res_value   (res_value),
      .res_meta    (res_meta),
      .res_position(res_position),
      .busy        (datapath_busy)
  );

  // POOLING
  logic                                        pool_valid;
  logic       [LANES_OUT-1:0][OUT_VALUE_W-1:0] pool_value;
  pack_meta_t                                  pool_meta;
  logic                                        pool_busy;
  logic                                        write_valid_in;
  logic       [LANES_OUT-1:0][OUT_VALUE_W-1:0] write_value_in;
  pack_meta_t                                  write_meta_in;

  jnp_vpu_pool u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ctl.flush),
      .begin_layer(begin_layer),
      .advance    (advance),
      .pool_en    (pool_en),
      .pool_max   (pool_max),
      .pool_size  (pool_size),
      .pool_stride(pool_stride),
      .pooled_h   (pooled_h),
      .pooled_w   (pooled_w),
      .groups     (pool_groups),
      .row_entries(pool_row_entries),
      .elem_log2  (elems_log2(out_prec)),
      .out_words  (out_words),
      .out_base   (out_base),
      .in_valid   (pool_en && res_valid),
      .in_value   (res_value),
      .in_meta    (res_meta),
      .in_position(res_position),
      .in_ready   (pool_ready),
      .out_valid  (pool_valid),
      .out_value  (pool_value),
      .out_meta   (pool_meta),
      .busy       (pool_busy)
  );

  assign write_valid_in = pool_en ? pool_valid : res_valid;
  assign write_value_in = pool_en ? pool_value : res_value;
  assign write_meta_in  = pool_en ? pool_meta : res_meta;

  // WRITE-BACK
  logic [WRITE_PORTS-1:0]                      write_valid;
  logic [WRITE_PORTS-1:0][   SPAD_WADDR_W-1:0] write_addr;
  logic [WRITE_PORTS-1:0][    SPAD_WORD_W-1:0] write_data;
  logic [WRITE_PORTS-1:0][SPAD_WORD_BYTES-1:0] write_mask;

  jnp_vpu_write u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (ctl.flush),
      .flush        (ctl.flush),
      .out_prec     (out_prec),
      .res_valid    (write_valid_in),
      .res_value    (write_value_in),
      .res_meta     (write_meta_in),
      .advance      (advance),
      .read_valid   ({spad_rd1.req_valid, spad_rd.req_valid}),
      .read_bank    (read_bank),
      .read_soon    (read_soon_banks),
      .req_valid    (write_valid),
      .req_addr     (write_addr),
      .req_wdata    (write_data),
      .req_wmask    (write_mask),
      .req_ready    ({spad_wr1.req_ready, spad_wr.req_ready}),
      .written_valid(written_valid),
      .written_bank (written_bank),
      .next_banks   (write_banks),
      .layer_done   (layer_done),
      .busy         (write_busy)
  );

  assign spad_wr.req_valid  = write_valid[0];
  assign spad_wr.req_write  = 1'b1;
  assign spad_wr.req_addr   = write_addr[0];
  assign spad_wr.req_wdata  = write_data[0];
  assign spad_wr.req_wmask  = write_mask[0];
  assign spad_wr1.req_valid = write_valid[1];
  assign spad_wr1.req_write = 1'b1;
  assign spad_wr1.req_addr  = write_addr[1];
  assign spad_wr1.req_wdata = write_data[1];
  assign spad_wr1.req_wmask = write_mask[1];

  // IDLE
  always_ff @(posedge clk) begin
    if (!rst_n) ctl.vpu_idle <= 1'b1;
    else
      ctl.vpu_idle <= state == STATE_IDLE && !ctl.start && !datapath_busy && !write_busy &&
        !pool_busy && !elt_busy && !intake_valid && reads_empty && !bias_busy;
  end

endmodule
