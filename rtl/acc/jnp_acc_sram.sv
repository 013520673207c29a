// Accumulator SRAM: eight single-port banks with (39,32) SECDED, one half beat a cycle.
module jnp_acc_sram
  import jnp_pkg::*;
  import jnp_acc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // WRITE PORT
    input  logic                             wr_valid,
    output logic                             wr_grant,
    input  logic [ ACC_ROW_W-1:0]            wr_row,
    input  logic [  ROTATE_W-1:0]            wr_rotate,  // lane l goes to bank l + rotate
    input  logic [HALF_LANES-1:0][ACC_W-1:0] wr_data,

    // READ PORT, data returns three cycles after the grant
    input  logic                                 rd_valid,
    output logic                                 rd_grant,
    input  logic [ ACC_BANKS-1:0][ACC_ROW_W-1:0] rd_rows,    // own row per bank
    input  logic [  ROTATE_W-1:0]                rd_rotate,  // lane l comes from bank l + rotate
    input  logic [HALF_LANES-1:0]                rd_lanes,   // lanes that carry outputs
    output logic                                 ret_valid,
    output logic [HALF_LANES-1:0][    ACC_W-1:0] ret_data,

    // ERROR EVENTS
    output logic [                            3:0] ce_count,
    output logic                                   ded_valid,
    output logic [ACC_ROW_W+$clog2(ACC_BANKS)-1:0] ded_index,
    output logic [                            3:0] ded_extra,  // further failing banks
    output logic                                   busy
);

  localparam int BANK_W = $clog2(ACC_BANKS);

  logic                                  prefer_read;
  logic [ ACC_BANKS-1:0][ ACC_ROW_W-1:0] bank_addr;
  logic [ ACC_BANKS-1:0][ACC_CODE_W-1:0] bank_rdata;

  // READ PIPELINE
  logic                                  r1_valid;
  logic [ ACC_BANKS-1:0][ ACC_ROW_W-1:0] r1_rows;
  logic [  ROTATE_W-1:0]                 r1_rotate;
  logic [HALF_LANES-1:0]                 r1_lanes;
  logic                                  r2_valid;
  logic [ ACC_BANKS-1:0][ ACC_ROW_W-1:0] r2_rows;
  logic [  ROTATE_W-1:0]                 r2_rotate;
  logic [ ACC_BANKS-1:0]                 r2_checked;
  logic [ ACC_BANKS-1:0][ACC_CODE_W-1:0] r2_code;
  logic [ ACC_BANKS-1:0][     ACC_W-1:0] decoded;
  logic [ ACC_BANKS-1:0]                 corrected;
  logic [ ACC_BANKS-1:0]                 uncorrectable;
  logic [ ACC_BANKS-1:0]                 lane_corrected;
  logic [ ACC_BANKS-1:0]                 lane_failed;
  logic [    BANK_W-1:0]                 ded_bank;

  // ARBITRATION
  // Every bank does the same kind of access, so a cycle is either one write or one read of a
  // half beat. Reads and writes alternate when both wait.
  assign wr_grant = wr_valid && (!rd_valid || !prefer_read);
  assign rd_grant = rd_valid && !wr_grant;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) prefer_read <= 1'b0;
    else if (wr_valid && rd_valid) prefer_read <= !prefer_read;
  end

  // BANKS
  for (genvar b = 0; b < ACC_BANKS; b++) begin : g_bank
    logic [ACC_CODE_W-1:0] code;
    logic [     ACC_W-1:0] data;

    assign data = wr_data[ROTATE_W'(b)-wr_rotate];
    assign bank_addr[b] = wr_grant ? wr_row : rd_rows[b];

    jnp_secded39_enc u_enc (
        .data  (data),
        .poison(1'b0),
        .code  (code)
    );

    jnp_ram_sp #(
        .WIDTH(ACC_CODE_W),
        .DEPTH(ACC_ROWS)
    ) u_ram (
        .clk  (clk),
        .en   (wr_grant || rd_grant),
        .we   (wr_grant),
        .addr (bank_addr[b]),
        .wdata(code),
        .rdata(bank_rdata[b])
    );

    jnp_secded39_dec u_dec (
        .code         (r2_code[b]),
        .data         (decoded[b]),
        .corrected    (corrected[b]),
        .uncorrectable(uncorrectable[b]),
        .poisoned     ()
    );
  end

  // READ RETURN
  // A flush drops the reads in flight, but a word already decoded keeps its correction count and
  // its double-bit report.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      r1_valid  <= 1'b0;
      r2_valid  <= 1'b0;
      ret_valid <= 1'b0;
    end else begin
      r1_valid  <= rd_grant;
      r2_valid  <= r1_valid;
      ret_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ce_count  <= '0;
      ded_valid <= 1'b0;
      ded_extra <= '0;
    end else begin
      ce_count  <= r2_valid ? 4'($countones(lane_corrected)) : '0;
      ded_valid <= r2_valid && lane_failed != '0;
      ded_extra <= r2_valid && lane_failed != '0 ? 4'($countones(lane_failed)) - 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      r1_rows   <= rd_rows;
      r1_rotate <= rd_rotate;
      r1_lanes  <= rd_lanes;
    end
    if (r1_valid) begin
      r2_rows   <= r1_rows;
      r2_rotate <= r1_rotate;
      r2_code   <= bank_rdata;
      for (int b = 0; b < ACC_BANKS; b++) r2_checked[b] <= r1_lanes[ROTATE_W'(b)-r1_rotate];
    end
    if (r2_valid) begin
      for (int l = 0; l < HALF_LANES; l++) ret_data[l] <= decoded[ROTATE_W'(l)+r2_rotate];
      ded_index <= {ded_bank, r2_rows[ded_bank]};
    end
  end

  // CHECKED BANKS
  // Only the banks of lanes that carry outputs are checked and counted, because the other lanes of
  // a half beat can hold words that the tile never wrote (mode W channels at or above OUT_C), whose
  // check bits are whatever the SRAM held before.
  assign lane_corrected = corrected & ~uncorrectable & r2_checked;
  assign lane_failed = uncorrectable & r2_checked;

  // The lowest failing bank of a half beat is reported and the others are counted.
  always_comb begin
    ded_bank = '0;
    for (int b = ACC_BANKS - 1; b >= 0; b--) begin
      if (lane_failed[b]) ded_bank = BANK_W'(b);
    end
  end

  assign busy = r1_valid || r2_valid || ret_valid;

  // BACKDOOR
`ifndef SYNTHESIS
  task automatic backdoor_flip(input int word_index, input int bit_index);
    logic [ACC_ROW_W-1:0] row;
    row = ACC_ROW_W'(word_index);
    case (word_index >> ACC_ROW_W)
      0: g_bank[0].u_ram.backdoor_flip(row, bit_index);
      1: g_bank[1].u_ram.backdoor_flip(row, bit_index);
      2: g_bank[2].u_ram.backdoor_flip(row, bit_index);
      3: g_bank[3].u_ram.backdoor_flip(row, bit_index);
      4: g_bank[4].u_ram.backdoor_flip(row, bit_index);
      5: g_bank[5].u_ram.backdoor_flip(row, bit_index);
      6: g_bank[6].u_ram.backdoor_flip(row, bit_index);
      7: g_bank[7].u_ram.backdoor_flip(row, bit_index);
      default: $error("backdoor_flip: word %0d is outside the accumulator SRAM", word_index);
    endcase
  endtask

  task automatic backdoor_write(input int word_index, input logic [ACC_CODE_W-1:0] code);
    logic [ACC_ROW_W-1:0] row;
    row = ACC_ROW_W'(word_index);
    case (word_index >> ACC_ROW_W)
      0: g_bank[0].u_ram.backdoor_write(row, code);
      1: g_bank[1].u_ram.backdoor_write(row, code);
      2: g_bank[2].u_ram.backdoor_write(row, code);
      3: g_bank[3].u_ram.backdoor_write(row, code);
      4: g_bank[4].u_ram.backdoor_write(row, code);
      5: g_bank[5].u_ram.backdoor_write(row, code);
      6: g_bank[6].u_ram.backdoor_write(row, code);
      7: g_bank[7].u_ram.backdoor_write(row, code);
      default: $error("backdoor_write: word %0d is outside the accumulator SRAM", word_index);
    endcase
  endtask
`endif

endmodule
