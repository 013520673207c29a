`timescale 1ns / 1ps

module tb_axil_host #(
    parameter int HOST = 0
) (
    input logic   clk,
    input logic   rst_n,
    input longint cycle,

    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  // CONFIGURATION
  int            max_delay = 3;
  int            ready_percent = 60;

  // STATE
  int            protocol_errors = 0;
  bit            write_busy = 1'b0;
  bit            read_busy = 1'b0;
  longint        last_write_cycle = -1;  // edge at which the last write had both AW and W accepted
  longint        last_read_cycle = -1;  // edge at which the last read address was accepted
  bit            was_in_reset = 1'b0;
  logic          prev_bvalid = 1'b0;
  logic          prev_bready = 1'b0;
  logic          prev_rvalid = 1'b0;
  logic          prev_rready = 1'b0;
  logic   [ 1:0] prev_bresp;
  logic   [33:0] prev_r;

  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  end

  function automatic void error(string message);
    protocol_errors++;
    $error("[axil host %0d] cycle %0d: %s", HOST, cycle, message);
    if (protocol_errors >= 200)
      $fatal(1, "axil host %0d stopped after %0d protocol errors", HOST, protocol_errors);
  endfunction

  function automatic int delay();
    return $urandom_range(max_delay);
  endfunction

  // REGISTER ACCESS
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    longint aw_cycle;
    longint w_cycle;
    int aw_wait = delay();
    int w_wait = delay();

    wait (!write_busy);
    write_busy = 1'b1;
    fork
      begin
        repeat (aw_wait) @(posedge clk);
        awaddr  <= addr;
        awprot  <= 3'($urandom);
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready);
        aw_cycle = cycle;
        awvalid <= 1'b0;
      end
      begin
        repeat (w_wait) @(posedge clk);
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready);
        w_cycle = cycle;
        wvalid <= 1'b0;
      end
    join
    last_write_cycle = aw_cycle > w_cycle ? aw_cycle : w_cycle;
    wait_b(resp);
    write_busy = 1'b0;
  endtask

  task automatic wait_b(output logic [1:0] resp);
    forever begin
      bready <= ($urandom_range(99) < ready_percent);
      @(posedge clk);
      if (bready && bvalid) break;
    end
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    wait (!read_busy);
    read_busy = 1'b1;
    repeat (delay()) @(posedge clk);
    araddr  <= addr;
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    last_read_cycle = cycle;
    arvalid <= 1'b0;
    wait_r(data, resp);
    read_busy = 1'b0;
  endtask

  task automatic wait_r(output logic [31:0] data, output logic [1:0] resp);
    forever begin
      rready <= ($urandom_range(99) < ready_percent);
      @(posedge clk);
      if (rready && rvalid) break;
    end
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  // Presents a write and a read in the first cycle after reset and reports whether each was accepted at once.
  task automatic access_at_reset_exit(input logic [11:0] write_addr, input logic [31:0] data,
                                      input logic [11:0] read_addr, output bit accepted,
                                      output logic [1:0] write_resp, output logic [31:0] read_data,
                                      output logic [1:0] read_resp);
    write_busy = 1'b1;
    read_busy  = 1'b1;
    do @(posedge clk); while (!rst_n);
    awaddr  <= write_addr;
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= 4'hF;
    wvalid  <= 1'b1;
    araddr  <= read_addr;
    arvalid <= 1'b1;
    @(posedge clk);
    accepted = awready && wready && arready;
    last_write_cycle = cycle;
    last_read_cycle = cycle;
    fork
      begin
        while (!awready) @(posedge clk);
        awvalid <= 1'b0;
      end
      begin
        while (!wready) @(posedge clk);
        wvalid <= 1'b0;
      end
      begin
        while (!arready) @(posedge clk);
        arvalid <= 1'b0;
      end
    join
    fork
      wait_b(write_resp);
      wait_r(read_data, read_resp);
    join
    write_busy = 1'b0;
    read_busy  = 1'b0;
  endtask

  // TIMED ACCESSES
  // Presents AW and W together and returns at the edge that accepted the later of the two.
  task automatic present_write(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    awaddr  <= addr;
    awprot  <= 3'($urandom);
    awvalid <= 1'b1;
    wdata   <= data;
    wstrb   <= strb;
    wvalid  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!aw_done && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (!w_done && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
    end
  endtask

  // Presents AW and W together so that both can be accepted at the edge whose cycle count is
  // target_edge. The edge that did accept them is returned, as in last_write_cycle.
  task automatic write_at(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          input longint target_edge, output longint accepted,
                          output logic [1:0] resp);
    wait (!write_busy);
    write_busy = 1'b1;
    do @(posedge clk); while (cycle < target_edge - 1);
    present_write(addr, data, strb);
    accepted = cycle;
    last_write_cycle = cycle;
    wait_b(resp);
    write_busy = 1'b0;
  endtask

  // A write, and a read whose address is accepted in the cycle in which the write takes effect,
  // so the read returns the value just before the write.
  task automatic write_with_read(
      input logic [11:0] write_addr, input logic [31:0] data, input logic [3:0] strb,
      input logic [11:0] read_addr, output longint write_edge, output longint read_edge,
      output logic [31:0] read_data, output logic [1:0] write_resp, output logic [1:0] read_resp);
    wait (!write_busy && !read_busy);
    write_busy = 1'b1;
    read_busy  = 1'b1;
    @(posedge clk);
    present_write(write_addr, data, strb);
    write_edge = cycle;
    last_write_cycle = cycle;
    araddr  <= read_addr;
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    read_edge = cycle;
    last_read_cycle = cycle;
    arvalid <= 1'b0;
    fork
      wait_b(write_resp);
      wait_r(read_data, read_resp);
    join
    write_busy = 1'b0;
    read_busy  = 1'b0;
  endtask

  // RESPONSE CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      if (was_in_reset && (awready || wready || arready || bvalid || rvalid))
        error("READY or VALID output high during reset");
      was_in_reset = 1'b1;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      prev_bvalid <= 1'b0;
      prev_rvalid <= 1'b0;
    end else begin
      was_in_reset = 1'b0;
      if (prev_bvalid && !prev_bready && (!bvalid || bresp != prev_bresp))
        error("B response changed or dropped before it was accepted");
      if (prev_rvalid && !prev_rready && (!rvalid || {rdata, rresp} != prev_r))
        error("R response changed or dropped before it was accepted");
      prev_bvalid <= bvalid;
      prev_bready <= bready;
      prev_bresp <= bresp;
      prev_rvalid <= rvalid;
      prev_rready <= rready;
      prev_r <= {rdata, rresp};
    end
  end

endmodule
