// Bias and multiplier sign of a channel window requested by the accumulator unit.
module jnp_vpu_bias
  import jnp_pkg::*;
  import jnp_vpu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic accept_en, // a layer is running

    // LAYER
    input logic [  WINDOW_IDX_W:0] windows,
    input logic [             6:0] last_window_channels,
    input logic [SPAD_WADDR_W-1:0] quant_base,

    // REQUEST
    input  logic                    req_valid,
    input  logic [WINDOW_IDX_W-1:0] req_window,
    output logic                    req_ready,

    // SCRATCHPAD READS, PORT 0
    output logic                    read_valid,
    output logic [SPAD_WADDR_W-1:0] read_addr,
    input  logic                    read_take,
    input  logic                    rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the bias and the multiplier of a parameter word are forwarded.
    input  logic [ SPAD_WORD_W-1:0] rsp_data,
    // verilator lint_on UNUSEDSIGNAL

    // RESPONSE
    output logic      entry_valid,
    output bias_fwd_t entry,
    output logic      entry_last,
    output logic      busy
);

  // REQUEST
  // A request is taken only after the previous response has sent its last entry. The
  // registers behind the ready load on a request while no response is open, without the
  // reset and flush terms of the ready, which keeps the late rst_n off their enables. They
  // matter only once open is set, and open does see the reset and the flush.
  logic                    open;
  logic                    load;
  logic [WINDOW_IDX_W-1:0] window;
  logic [             6:0] channels;  // of the window, below OUT_C
  logic [             6:0] issued;
  logic [             6:0] received;
  logic                    final_response;

  assign req_ready      = rst_n && !flush && accept_en && !open;
  assign load           = req_valid && !open;
  assign final_response = received + 1'b1 == channels;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) open <= 1'b0;
    else if (load && accept_en) open <= 1'b1;
    else if (entry_valid && entry_last) open <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      window <= req_window;
      channels <= (WINDOW_IDX_W + 1)'(req_window) + 1'b1 == windows ?
          last_window_channels : 7'(WINDOW_CHANNELS);
    end
  end

  // READS
  always_ff @(posedge clk) begin
    if (load) begin
      issued    <= '0;
      read_addr <= quant_base + SPAD_WADDR_W'({req_window, 6'd0});
    end else if (read_valid && read_take) begin
      issued    <= issued + 1'b1;
      read_addr <= read_addr + 1'b1;
    end
  end

  assign read_valid = open && issued != channels;

  // ENTRIES
  always_ff @(posedge clk) begin
    if (load) received <= '0;
    else if (rsp_valid) received <= received + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_valid <= 1'b0;
      entry_last  <= 1'b0;
    end else begin
      entry_valid <= rsp_valid && open;
      entry_last  <= rsp_valid && open && final_response;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      entry.channel       <= {window, received[5:0]};
      entry.bias          <= rsp_data[31:0];
      entry.mult_positive <= !rsp_data[63] && rsp_data[62:32] != '0;
    end
  end

  assign busy = open;

endmodule
