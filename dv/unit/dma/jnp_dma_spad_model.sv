// Scratchpad model behind the two DMA write ports and the two DMA read ports.
module jnp_dma_spad_model
  import jnp_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jnp_spad_if.spad wr0,
          jnp_spad_if.spad wr1,
          jnp_spad_if.spad rd,
          jnp_spad_if.spad rd1
);

  // SETTINGS, written by the testbench
  int stall = 25;  // percent of cycles a port is not ready
  int seed = 1;
  int errors = 0;

  function automatic void complain(input string message);
    errors++;
    $error("%s", message);
  endfunction

  byte mem[SPAD_BYTES];
  bit poisoned[int];  // word addresses that read back with rsp_error
  int write_count = 0;
  bit seeded = 0;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // WRITE PORTS
  task automatic take_write(input logic [SPAD_WADDR_W-1:0] addr, input logic [127:0] data,
                            input logic [15:0] mask, input logic write);
    if (!write) complain("read request on a DMA write port");
    if (mask == '0) complain("write request with an empty mask");
    for (int b = 0; b < SPAD_WORD_BYTES; b++) begin
      if (mask[b]) mem[int'(addr)*SPAD_WORD_BYTES+b] = data[8*b+:8];
    end
    if (mask == '1) poisoned.delete(int'(addr));
    write_count++;
  endtask

  always @(posedge clk) begin
    if (!seeded) begin
      process::self().srandom(seed);
      seeded = 1;
    end
    if (!rst_n) begin
      wr0.req_ready <= 1'b0;
      wr1.req_ready <= 1'b0;
    end else begin
      if (wr0.req_valid && wr0.req_ready) begin
        take_write(wr0.req_addr, wr0.req_wdata, wr0.req_wmask, wr0.req_write);
        if (wr0.req_addr[0]) complain("odd word on port 0");
      end
      if (wr1.req_valid && wr1.req_ready) begin
        take_write(wr1.req_addr, wr1.req_wdata, wr1.req_wmask, wr1.req_write);
        if (!wr1.req_addr[0]) complain("even word on port 1");
      end
      wr0.req_ready <= !chance(stall);
      wr1.req_ready <= !chance(stall);
    end
  end

  // READ PORTS
  // Port rd takes the even words of a store and rd1 the odd ones.
  logic                    pipe_valid[2] [SPAD_RD_LATENCY];
  logic [ SPAD_WORD_W-1:0] pipe_data [2] [SPAD_RD_LATENCY];
  logic                    pipe_error[2] [SPAD_RD_LATENCY];
  logic                    req_valid [2];
  logic                    req_write [2];
  logic [SPAD_WADDR_W-1:0] req_addr  [2];
  logic                    req_ready [2];

  assign req_valid[0]  = rd.req_valid;
  assign req_write[0]  = rd.req_write;
  assign req_addr[0]   = rd.req_addr;
  assign rd.req_ready  = req_ready[0];
  assign rd.rsp_valid  = pipe_valid[0][SPAD_RD_LATENCY-1];
  assign rd.rsp_rdata  = pipe_data[0][SPAD_RD_LATENCY-1];
  assign rd.rsp_error  = pipe_error[0][SPAD_RD_LATENCY-1];

  assign req_valid[1]  = rd1.req_valid;
  assign req_write[1]  = rd1.req_write;
  assign req_addr[1]   = rd1.req_addr;
  assign rd1.req_ready = req_ready[1];
  assign rd1.rsp_valid = pipe_valid[1][SPAD_RD_LATENCY-1];
  assign rd1.rsp_rdata = pipe_data[1][SPAD_RD_LATENCY-1];
  assign rd1.rsp_error = pipe_error[1][SPAD_RD_LATENCY-1];

  int reads[2] = '{0, 0};

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (!rst_n) begin
        req_ready[p] <= 1'b0;
        for (int s = 0; s < SPAD_RD_LATENCY; s++) pipe_valid[p][s] <= 1'b0;
      end else begin
        logic [SPAD_WORD_W-1:0] data;
        logic accept;
        for (int s = SPAD_RD_LATENCY - 1; s > 0; s--) begin
          pipe_valid[p][s] <= pipe_valid[p][s-1];
          pipe_data[p][s]  <= pipe_data[p][s-1];
          pipe_error[p][s] <= pipe_error[p][s-1];
        end
        for (int b = 0; b < SPAD_WORD_BYTES; b++) begin
          data[8*b+:8] = mem[int'(req_addr[p])*SPAD_WORD_BYTES+b];
        end
        accept = req_valid[p] && req_ready[p];
        pipe_valid[p][0] <= accept;
        pipe_data[p][0]  <= data;
        pipe_error[p][0] <= poisoned.exists(int'(req_addr[p]));
        if (accept && req_write[p]) complain("write request on a DMA read port");
        if (accept && req_addr[p][0] != p[0])
          complain($sformatf("word %0h on read port %0d", req_addr[p], p));
        if (accept) reads[p]++;
        req_ready[p] <= !chance(stall);
      end
    end
  end

endmodule
