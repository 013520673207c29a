// Residue check of every drained tile against the PEs' residue lanes.
module jnp_acc_residue
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                              in_valid,
    input logic [DRAIN_LANES-1:0][ACC_W-1:0] in_values,
    input logic                              in_pe_last,
    input logic [            1:0]            in_lane,
    input logic [            1:0]            in_wrap,
    input logic                              in_fault,
    input logic                              in_last,
    input logic [ ERR_ADDR_W-1:0]            in_addr,     // with in_last

    output logic                  fail_valid,
    output logic [ERR_ADDR_W-1:0] fail_addr,
    output logic                  busy
);

  logic [DRAIN_LANES-1:0][1:0] value_res;

  // STAGE 1
  logic                        s1_valid;
  logic [DRAIN_LANES-1:0][1:0] s1_value_res;
  logic                        s1_pe_last;
  logic [            1:0]      s1_lane_res;
  logic [            1:0]      s1_wrap_res;
  logic                        s1_res_fault;
  logic                        s1_tile_last;
  logic [ ERR_ADDR_W-1:0]      s1_addr;

  // TILE SUMS
  logic [            1:0]      value_sum;
  logic [            1:0]      wrap_sum;
  logic [            1:0]      lane_sum;
  logic                        fault_seen;
  logic [            1:0]      value_next;
  logic [            1:0]      wrap_next;
  logic [            1:0]      lane_next;
  logic                        fault_next;

  // VALUE RESIDUES
  always_ff @(posedge clk) begin
    if (!rst_n || flush) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  always_comb begin
    for (int j = 0; j < DRAIN_LANES; j++) value_res[j] = mod3_value(in_values[j]);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_value_res <= value_res;
      s1_pe_last   <= in_pe_last;
      s1_lane_res  <= in_lane;
      s1_wrap_res  <= in_wrap;
      s1_res_fault <= in_fault;
      s1_tile_last <= in_last;
      s1_addr      <= in_addr;
    end
  end

  // ACCUMULATE AND CHECK
  assign value_next = mod3_add(value_sum, mod3_sum16(s1_value_res));
  assign wrap_next  = s1_pe_last ? mod3_add(wrap_sum, s1_wrap_res) : wrap_sum;
  assign lane_next  = s1_pe_last ? mod3_add(lane_sum, s1_lane_res) : lane_sum;
  assign fault_next = fault_seen || (s1_pe_last && s1_res_fault);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      value_sum  <= '0;
      wrap_sum   <= '0;
      lane_sum   <= '0;
      fault_seen <= 1'b0;
      fail_valid <= 1'b0;
    end else begin
      fail_valid <= 1'b0;
      if (s1_valid && s1_tile_last) begin
        value_sum  <= '0;
        wrap_sum   <= '0;
        lane_sum   <= '0;
        fault_seen <= 1'b0;
        fail_valid <= fault_next || mod3_add(value_next, wrap_next) != lane_next;
      end else if (s1_valid) begin
        value_sum  <= value_next;
        wrap_sum   <= wrap_next;
        lane_sum   <= lane_next;
        fault_seen <= fault_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid && s1_tile_last) fail_addr <= s1_addr;
  end

  assign busy = s1_valid;

endmodule
