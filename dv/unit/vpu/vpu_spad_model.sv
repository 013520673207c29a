// Scratchpad model behind the post-processor's two read and two write ports.
module vpu_spad_model
  import jnp_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jnp_spad_if.spad rd,
          jnp_spad_if.spad rd1,
          jnp_spad_if.spad wr,
          jnp_spad_if.spad wr1
);

  localparam int WORDS = 1 << SPAD_WADDR_W;
  localparam int READ_PORTS = 2;

  logic [SPAD_WORD_W-1:0] mem                   [WORDS];

  // Percentages of cycles with req_ready high, set by the test.
  int                     read_ready_pct = 100;
  int                     write_ready_pct = 100;

  // Writes are allowed in [write_lo, write_hi) only.
  int                     write_lo = 0;
  int                     write_hi = 0;
  int                     bad_writes = 0;
  int                     writes = 0;
  int                     partial_writes = 0;
  int                     reads = 0;

  // BANK WRITE-BACK
  // As in the scratchpad, a bank cannot start a read three cycles after it accepted a write,
  // unless the test turns the rule off.
  localparam int WRITE_BACK_DELAY = 3;

  bit write_back_slots = 1'b1;

  logic [SPAD_BANKS-1:0] written_banks[WRITE_BACK_DELAY];
  logic [SPAD_BANKS-1:0] accepted_banks;

  always_comb begin
    accepted_banks = '0;
    if (wr.req_valid && wr.req_ready) accepted_banks[spad_bank(wr.req_addr)] = 1'b1;
    if (wr1.req_valid && wr1.req_ready) accepted_banks[spad_bank(wr1.req_addr)] = 1'b1;
  end

  always @(posedge clk) begin
    written_banks[0] <= rst_n ? accepted_banks : '0;
    for (int i = 1; i < WRITE_BACK_DELAY; i++) written_banks[i] <= written_banks[i-1];
  end

  // READ PORTS
  logic [     READ_PORTS-1:0] req_valid;
  logic [     READ_PORTS-1:0] req_ready;
  logic [     READ_PORTS-1:0] ready_draw;
  logic [   SPAD_WADDR_W-1:0] req_addr   [READ_PORTS];
  logic [SPAD_RD_LATENCY-1:0] pipe_valid [READ_PORTS];
  logic [    SPAD_WORD_W-1:0] pipe_data  [READ_PORTS] [SPAD_RD_LATENCY];

  assign req_valid   = {rd1.req_valid, rd.req_valid};
  assign req_addr[0] = rd.req_addr;
  assign req_addr[1] = rd1.req_addr;
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      req_ready[p] = rst_n && ready_draw[p] &&
          !(write_back_slots && written_banks[WRITE_BACK_DELAY-1][spad_bank(req_addr[p])]);
    end
  end

  assign rd.req_ready  = req_ready[0];
  assign rd1.req_ready = req_ready[1];

  always @(posedge clk) begin
    for (int p = 0; p < READ_PORTS; p++) begin
      if (!rst_n) begin
        pipe_valid[p] <= '0;
        ready_draw[p] <= 1'b0;
      end else begin
        pipe_valid[p]   <= {pipe_valid[p][SPAD_RD_LATENCY-2:0], req_valid[p] && req_ready[p]};
        pipe_data[p][0] <= req_valid[p] && req_ready[p] ? mem[req_addr[p]] : 'x;
        for (int i = 1; i < SPAD_RD_LATENCY; i++) pipe_data[p][i] <= pipe_data[p][i-1];
        ready_draw[p] <= $urandom_range(99) < read_ready_pct;
        if (req_valid[p] && req_ready[p]) reads++;
      end
    end
  end

  assign rd.rsp_valid  = pipe_valid[0][SPAD_RD_LATENCY-1];
  assign rd.rsp_rdata  = rd.rsp_valid ? pipe_data[0][SPAD_RD_LATENCY-1] : 'x;
  assign rd.rsp_error  = 1'b0;
  assign rd1.rsp_valid = pipe_valid[1][SPAD_RD_LATENCY-1];
  assign rd1.rsp_rdata = rd1.rsp_valid ? pipe_data[1][SPAD_RD_LATENCY-1] : 'x;
  assign rd1.rsp_error = 1'b0;

  // WRITE PORTS
  task automatic write_word(input logic [SPAD_WADDR_W-1:0] addr, input logic [SPAD_WORD_W-1:0] data,
                            input logic [SPAD_WORD_BYTES-1:0] mask);
    writes++;
    if (mask != '1) partial_writes++;
    if (int'(addr) < write_lo || int'(addr) >= write_hi) begin
      bad_writes++;
      $error("write to word 0x%0h outside the output region [0x%0h, 0x%0h)", addr, write_lo,
             write_hi);
    end
    for (int b = 0; b < SPAD_WORD_BYTES; b++) begin
      if (mask[b]) begin
        if ($isunknown(data[8*b+:8])) begin
          $error("unknown data in written byte %0d of word 0x%0h", b, addr);
        end
        mem[addr][8*b+:8] <= data[8*b+:8];
      end
    end
  endtask

  // As in the scratchpad, reset masks the readies on their way out.
  logic [1:0] write_draw;

  assign wr.req_ready  = rst_n && write_draw[0];
  assign wr1.req_ready = rst_n && write_draw[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_draw <= '0;
    end else begin
      if (wr.req_valid && wr.req_ready) write_word(wr.req_addr, wr.req_wdata, wr.req_wmask);
      if (wr1.req_valid && wr1.req_ready) write_word(wr1.req_addr, wr1.req_wdata, wr1.req_wmask);
      write_draw[0] <= $urandom_range(99) < write_ready_pct;
      write_draw[1] <= $urandom_range(99) < write_ready_pct;
    end
  end

  assign wr.rsp_valid  = 1'b0;
  assign wr.rsp_rdata  = '0;
  assign wr.rsp_error  = 1'b0;
  assign wr1.rsp_valid = 1'b0;
  assign wr1.rsp_rdata = '0;
  assign wr1.rsp_error = 1'b0;

endmodule
