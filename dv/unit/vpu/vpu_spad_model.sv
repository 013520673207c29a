// Scratchpad model behind the post-processor's read and write ports.
module vpu_spad_model
  import jnp_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          jnp_spad_if.spad rd,
          jnp_spad_if.spad wr
);

  localparam int WORDS = 1 << SPAD_WADDR_W;

  logic [    SPAD_WORD_W-1:0] mem                   [          WORDS];

  // Percentages of cycles with req_ready high, set by the test.
  int                         read_ready_pct = 100;
  int                         write_ready_pct = 100;

  // Writes are allowed in [write_lo, write_hi) only.
  int                         write_lo = 0;
  int                         write_hi = 0;
  int                         bad_writes = 0;
  int                         writes = 0;
  int                         partial_writes = 0;
  int                         reads = 0;

  // READ PORT
  logic [SPAD_RD_LATENCY-1:0] pipe_valid;
  logic [    SPAD_WORD_W-1:0] pipe_data             [SPAD_RD_LATENCY];

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid   <= '0;
      rd.req_ready <= 1'b0;
    end else begin
      pipe_valid   <= {pipe_valid[SPAD_RD_LATENCY-2:0], rd.req_valid && rd.req_ready};
      pipe_data[0] <= rd.req_valid && rd.req_ready ? mem[rd.req_addr] : 'x;
      for (int i = 1; i < SPAD_RD_LATENCY; i++) pipe_data[i] <= pipe_data[i-1];
      rd.req_ready <= $urandom_range(99) < read_ready_pct;
      if (rd.req_valid && rd.req_ready) reads++;
    end
  end

  assign rd.rsp_valid = pipe_valid[SPAD_RD_LATENCY-1];
  assign rd.rsp_rdata = pipe_valid[SPAD_RD_LATENCY-1] ? pipe_data[SPAD_RD_LATENCY-1] : 'x;
  assign rd.rsp_error = 1'b0;

  // WRITE PORT
  always @(posedge clk) begin
    if (!rst_n) begin
      wr.req_ready <= 1'b0;
    end else begin
      if (wr.req_valid && wr.req_ready) begin
        writes++;
        if (wr.req_wmask != '1) partial_writes++;
        if (int'(wr.req_addr) < write_lo || int'(wr.req_addr) >= write_hi) begin
          bad_writes++;
          $error("write to word 0x%0h outside the output region [0x%0h, 0x%0h)", wr.req_addr,
                 write_lo, write_hi);
        end
        for (int b = 0; b < SPAD_WORD_BYTES; b++) begin
          if (wr.req_wmask[b]) begin
            if ($isunknown(wr.req_wdata[8*b+:8])) begin
              $error("unknown data in written byte %0d of word 0x%0h", b, wr.req_addr);
            end
            mem[wr.req_addr][8*b+:8] <= wr.req_wdata[8*b+:8];
          end
        end
      end
      wr.req_ready <= $urandom_range(99) < write_ready_pct;
    end
  end

  assign wr.rsp_valid = 1'b0;
  assign wr.rsp_rdata = '0;
  assign wr.rsp_error = 1'b0;

endmodule
