// Activation table and requantization parameter windows of the post-processor.
module jnp_vpu_param
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic begin_layer,
    input logic issue_en,     // new reads may start

    // LAYER
    input logic                    bias_en,
    input logic                    table_en,
    input logic [  WINDOW_IDX_W:0] windows,               // ceil(OUT_C / 64)
    input logic [             6:0] last_window_channels,
    input logic [SPAD_WADDR_W-1:0] quant_base,            // word address
    input logic [SPAD_WADDR_W-1:0] table_base,

    // LOOKUP
    input  logic                         lookup_valid,
    input  logic         [    DIM_W-1:0] lookup_c0,
    output logic                         lookup_hit,
    output logic                         table_loaded,
    input  logic                         lookup_take,
    output quant_param_t [LANES_OUT-1:0] lane_param,    // one cycle after the take

    // ACTIVATION TABLE
    output logic [TABLE_SEGMENTS-1:1][31:0] breakpoints,
    output logic [TABLE_SEGMENTS-1:0][15:0] slopes,
    output logic [TABLE_SEGMENTS-1:0][31:0] offsets,

    // SCRATCHPAD READS
    output logic                    req_valid,
    output logic [SPAD_WADDR_W-1:0] req_addr,
    input  logic                    req_grant,
    input  logic                    rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Bytes 12 to 15 of table and parameter words are ignored.
    input  logic [ SPAD_WORD_W-1:0] rsp_data
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int TABLE_COUNT_W = TABLE_IDX_W + 1;

  // TABLE LOAD
  logic [TABLE_COUNT_W-1:0] table_issued;
  logic [TABLE_COUNT_W-1:0] table_received;
  logic                     table_requesting;
  logic                     table_response;

  assign table_requesting = table_en && table_issued != TABLE_COUNT_W'(TABLE_SEGMENTS);
  assign table_response = rsp_valid && table_en && table_received != TABLE_COUNT_W'(TABLE_SEGMENTS);
  assign table_loaded = !table_en || table_received == TABLE_COUNT_W'(TABLE_SEGMENTS);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_layer) begin
      table_issued   <= '0;
      table_received <= '0;
    end else begin
      if (table_requesting && req_valid && req_grant) table_issued <= table_issued + 1'b1;
      if (table_response) table_received <= table_received + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (table_response) begin
      if (table_received != '0) begin
        breakpoints[table_received[TABLE_IDX_W-1:0]] <= rsp_data[31:0];
      end
      slopes[table_received[TABLE_IDX_W-1:0]]  <= rsp_data[47:32];
      offsets[table_received[TABLE_IDX_W-1:0]] <= rsp_data[95:64];
    end
  end

  // WINDOW SLOTS
  logic [WINDOW_SLOTS-1:0]                   slot_valid;  // tag assigned
  logic [WINDOW_SLOTS-1:0]                   slot_full;
  logic [WINDOW_SLOTS-1:0][WINDOW_IDX_W-1:0] slot_tag;
  logic                                      last_slot;  // slot of the latest beat
  logic                                      last_valid;
  logic [WINDOW_IDX_W-1:0]                   lookup_window;
  logic [WINDOW_SLOTS-1:0]                   slot_hit;
  logic                                      hit_slot;

  assign lookup_window = lookup_c0[DIM_W-1:6];

  always_comb begin
    for (int s = 0; s < WINDOW_SLOTS; s++) begin
      slot_hit[s] = slot_full[s] && slot_tag[s] == lookup_window;
    end
  end

  assign lookup_hit = |slot_hit;
  assign hit_slot   = slot_hit[1];

  // FETCH CHOICE
  // The slot not used by the latest beat is refilled, with a missing window when a beat
  // waits for one, else with the window after the latest beat's.
  logic                    fetch_busy;
  logic                    fetch_slot;
  logic [             6:0] fetch_count;
  logic [             6:0] fetch_issued;
  logic [             6:0] fetch_received;
  logic                    target_slot;
  logic [WINDOW_IDX_W-1:0] latest_window;
  logic [WINDOW_IDX_W-1:0] following_window;
  logic [WINDOW_IDX_W-1:0] wanted_window;
  logic                    wanted_present;
  logic                    fetch_start;
  logic                    fetch_response;
  logic                    fetch_last_response;

  assign target_slot = !last_slot;
  assign latest_window = slot_tag[last_slot];
  assign following_window = (WINDOW_IDX_W + 1)'(latest_window) + 1'b1 == windows ?
      '0 : latest_window + 1'b1;

  always_comb begin
    if (lookup_valid && !lookup_hit) wanted_window = lookup_window;
    else if (last_valid) wanted_window = following_window;
    else wanted_window = '0;
  end

  always_comb begin
    wanted_present = 1'b0;
    for (int s = 0; s < WINDOW_SLOTS; s++) begin
      if (slot_valid[s] && slot_tag[s] == wanted_window) wanted_present = 1'b1;
    end
  end

  assign fetch_start = issue_en && !fetch_busy && !table_requesting && !wanted_present &&
      !(lookup_take && hit_slot == target_slot);
  assign fetch_response = rsp_valid && !table_response;
  assign fetch_last_response = fetch_response && fetch_received + 1'b1 == fetch_count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_layer) begin
      slot_valid <= '0;
      slot_full  <= '0;
      last_slot  <= 1'b1;
      last_valid <= 1'b0;
      fetch_busy <= 1'b0;
    end else begin
      if (lookup_take) begin
        last_slot  <= hit_slot;
        last_valid <= 1'b1;
      end

      if (fetch_start) begin
        slot_valid[target_slot] <= 1'b1;
        slot_full[target_slot]  <= 1'b0;
        fetch_busy              <= 1'b1;
      end

      if (fetch_last_response) begin
        slot_full[fetch_slot] <= 1'b1;
        fetch_busy            <= 1'b0;
        if (!last_valid) begin
          last_slot  <= fetch_slot;
          last_valid <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      slot_tag[target_slot] <= wanted_window;
      fetch_slot <= target_slot;
      fetch_count           <= (WINDOW_IDX_W + 1)'(wanted_window) + 1'b1 == windows ?
          last_window_channels : 7'(WINDOW_CHANNELS);
      fetch_issued <= '0;
      fetch_received <= '0;
    end else begin
      if (!table_requesting && req_valid && req_grant) fetch_issued <= fetch_issued + 1'b1;
      if (fetch_response) fetch_received <= fetch_received + 1'b1;
    end
  end

  // READ REQUESTS
  logic [SPAD_WADDR_W-1:0] fetch_addr;

  always_ff @(posedge clk) begin
    if (begin_layer) fetch_addr <= table_base;
    else if (fetch_start) fetch_addr <= quant_base + SPAD_WADDR_W'({wanted_window, 6'd0});
    else if (req_valid && req_grant) fetch_addr <= fetch_addr + 1'b1;
  end

  assign req_valid = (table_requesting || (fetch_busy && fetch_issued != fetch_count)) && issue_en;
  assign req_addr  = fetch_addr;

  // PARAMETER STORE
  // One RAM a lane, each row one group of 16 channels of one slot. A layer without bias stores
  // zero in its place, which keeps the layer flag off the lanes' first add.
  quant_param_t                   write_param;
  logic         [PARAM_ROW_W-1:0] write_row;
  logic         [PARAM_ROW_W-1:0] read_row;
  quant_param_t [  LANES_OUT-1:0] read_row_q;
  logic         [            3:0] rotate_q;

  assign write_param = '{
          bias: bias_en ? rsp_data[31:0] : '0,
          multiplier: rsp_data[63:32],
          shift: rsp_data[69:64]
      };
  assign write_row = {fetch_slot, fetch_received[5:4]};
  assign read_row = {hit_slot, lookup_c0[5:4]};

  for (genvar l = 0; l < LANES_OUT; l++) begin : g_store
    jnp_ram_1r1w #(
        .WIDTH(QUANT_PARAM_W),
        .DEPTH(PARAM_ROWS)
    ) u_ram (
        .clk  (clk),
        .we   (fetch_response && fetch_received[3:0] == 4'(l)),
        .waddr(write_row),
        .wdata(write_param),
        .re   (lookup_take),
        .raddr(read_row),
        .rdata(read_row_q[l])
    );
  end

  always_ff @(posedge clk) begin
    if (lookup_take) rotate_q <= lookup_c0[3:0];
  end

  // A beat that starts inside a group takes the rest of the group from lane 0 on.
  always_comb begin
    for (int l = 0; l < LANES_OUT; l++) lane_param[l] = read_row_q[4'(l)+rotate_q];
  end

endmodule
