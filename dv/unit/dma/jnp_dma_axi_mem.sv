// AXI4 memory model with random latency, reordering by ID, backpressure and error windows.
module jnp_dma_axi_mem
  import jnp_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam longint ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;

  // SETTINGS, written by the testbench
  int fixed_latency = 0;  // cycles from AR to first beat, 0 for random timing
  int latency_min = 1;
  int latency_max = 150;
  int stall = 25;  // percent of cycles each ready or valid is held low
  int aw_with_w = 0;  // take an address only together with the first beat of its data
  int seed = 1;
  int errors = 0;

  function automatic void complain(input string message);
    errors++;
    $error("%s", message);
  endfunction

  typedef struct {
    longint     lo;
    longint     hi;
    logic [1:0] resp;
  } window_t;

  window_t read_windows[$];
  window_t write_windows[$];

  // CONTENTS
  byte mem[longint];

  function automatic byte init_byte(longint addr);
    longint h;
    h = (addr & ADDR_MASK) * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 41);
  endfunction

  function automatic byte peek(longint addr);
    addr &= ADDR_MASK;
    return mem.exists(addr) ? mem[addr] : init_byte(addr);
  endfunction

  // Response to the 32-byte beat at addr.
  function automatic logic [1:0] window_resp(ref window_t windows[$], input longint addr);
    foreach (windows[i]) begin
      if (addr < windows[i].hi && addr + AXI_STRB_W > windows[i].lo) return windows[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // STATISTICS
  longint cycle = 0;
  int     ar_count = 0;
  int     r_burst_count = 0;
  int     aw_count = 0;
  int     w_burst_count = 0;
  int     b_count = 0;
  longint first_read_error = -1;  // ARADDR of the first burst answered with an error
  longint first_write_error = -1;

  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     sent;
    longint due;
    bit     error;
  } burst_t;

  burst_t reads      [$];
  burst_t writes     [$];
  burst_t responses  [$];
  bit     seeded = 0;

  // WRITE READIES
  // A burst is open while its taken address still owes W beats, and a pair is an address waiting
  // together with its first beat.
  bit     open_burst;
  bit     pair;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int pick_latency();
    if (fixed_latency > 0) return fixed_latency;
    return $urandom_range(latency_max, latency_min);
  endfunction

  // AR AND R
  always @(posedge clk) begin
    if (!seeded) begin
      process::self().srandom(seed);
      seeded = 1;
    end
    cycle++;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      reads.delete();
    end else begin
      if (arvalid && arready) begin
        burst_t b;
        b.id   = arid;
        b.addr = araddr;
        b.len  = arlen;
        b.sent = 0;
        b.due  = cycle + pick_latency();
        if (fixed_latency > 0 && reads.size() > 0 && reads[$].due + reads[$].len + 1 > b.due) begin
          b.due = reads[$].due + reads[$].len + 1;
        end
        b.error = 0;
        reads.push_back(b);
        ar_count++;
      end
      arready <= fixed_latency > 0 ? 1'b1 : !chance(stall);

      if (rvalid && rready) begin
        int k;
        k = -1;
        foreach (reads[i]) begin
          if (k < 0 && reads[i].id == rid) k = i;
        end
        if (rresp != AXI_RESP_OKAY && !reads[k].error) begin
          reads[k].error = 1;
          if (first_read_error < 0) first_read_error = reads[k].addr;
        end
        reads[k].sent++;
        if (reads[k].sent > reads[k].len) begin
          reads.delete(k);
          r_burst_count++;
        end
      end

      if (!rvalid || rready) begin
        int pick;
        automatic int ready_ids[$];
        automatic bit seen[int];
        pick = -1;
        foreach (reads[i]) begin
          if (!seen.exists(reads[i].id)) begin
            seen[reads[i].id] = 1;
            if (reads[i].due <= cycle) ready_ids.push_back(i);
          end
        end
        if (fixed_latency > 0) begin
          if (reads.size() > 0 && reads[0].due <= cycle) pick = 0;
        end else if (ready_ids.size() > 0 && !chance(stall)) begin
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
        end
        rvalid <= pick >= 0;
        if (pick >= 0) begin
          longint beat_addr;
          logic [AXI_DATA_W-1:0] data;
          beat_addr = ((reads[pick].addr & ~64'd31) + 32 * reads[pick].sent) & ADDR_MASK;
          for (int b = 0; b < AXI_STRB_W; b++) data[8*b+:8] = peek(beat_addr + b);
          rid   <= AXI_ID_W'(reads[pick].id);
          rdata <= data;
          rresp <= window_resp(read_windows, beat_addr);
          rlast <= reads[pick].sent == reads[pick].len;
        end
      end
    end
  end

  // AW, W AND B
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      writes.delete();
      responses.delete();
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        b.id = awid;
        b.addr = awaddr;
        b.len = awlen;
        b.sent = 0;
        b.due = 0;
        b.error = 0;
        writes.push_back(b);
        aw_count++;
      end

      if (wvalid && wready) begin
        int k;
        longint beat_addr;
        k = -1;
        foreach (writes[i]) begin
          if (k < 0 && writes[i].sent <= writes[i].len) k = i;
        end
        if (k < 0) begin
          complain("W beat with no AW outstanding");
        end else begin
          beat_addr = ((writes[k].addr & ~64'd31) + 32 * writes[k].sent) & ADDR_MASK;
          if (window_resp(write_windows, beat_addr) != AXI_RESP_OKAY) writes[k].error = 1;
          if (!writes[k].error) begin
            for (int b = 0; b < AXI_STRB_W; b++) begin
              if (wstrb[b]) mem[(beat_addr+b)&ADDR_MASK] = wdata[8*b+:8];
            end
          end
          if (wlast != (writes[k].sent == writes[k].len)) complain("WLAST on the wrong beat");
          writes[k].sent++;
          if (writes[k].sent > writes[k].len) begin
            writes[k].due = cycle + pick_latency() / 4 + 1;
            responses.push_back(writes[k]);
            w_burst_count++;
          end
        end
      end
      while (writes.size() > 0 && writes[0].sent > writes[0].len) void'(writes.pop_front());

      // Data is taken only for a taken address, or in the same cycle as its address. In the
      // aw_with_w mode an address waits for its data, as AXI allows a subordinate to do.
      open_burst = writes.size() > 0;
      if (aw_with_w != 0) begin
        pair = awvalid && wvalid && !(awvalid && awready) && !open_burst;
        awready <= pair;
        wready  <= open_burst ? !chance(stall) : pair;
      end else begin
        awready <= fixed_latency > 0 ? 1'b1 : !chance(stall);
        wready  <= open_burst && (fixed_latency > 0 ? 1'b1 : !chance(stall));
      end

      if (bvalid && bready) begin
        int k;
        k = -1;
        foreach (responses[i]) begin
          if (k < 0 && responses[i].due < 0) k = i;
        end
        if (bresp != AXI_RESP_OKAY && first_write_error < 0) first_write_error = responses[k].addr;
        responses.delete(k);
        b_count++;
      end

      if (!bvalid || bready) begin
        automatic int ready_list[$];
        foreach (responses[i]) begin
          if (responses[i].due >= 0 && responses[i].due <= cycle) ready_list.push_back(i);
        end
        bvalid <= 1'b0;
        if (ready_list.size() > 0 && (fixed_latency > 0 || !chance(stall))) begin
          int pick;
          pick = ready_list[fixed_latency>0?0 : $urandom_range(ready_list.size()-1)];
          responses[pick].due = -1;  // on the bus
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(responses[pick].id);
          bresp <= responses[pick].error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end
      end
    end
  end

endmodule
