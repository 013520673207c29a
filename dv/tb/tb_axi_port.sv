`timescale 1ns / 1ps

module tb_axi_port #(
    parameter int PORT = 0
) (
    input logic   clk,
    input logic   rst_n,
    input longint cycle,

    input  logic [  5:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  5:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  5:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  5:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import tb_mem_pkg::*;

  localparam int READ_IDS = 24;
  localparam int WRITE_IDS = 16;

  typedef struct packed {
    logic [5:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [63:0] ready;
    logic [1:0]  resp;
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
    longint       at;
  } w_beat_t;

  typedef struct {
    longint unsigned addr;
    logic [255:0]    data;
    logic [31:0]     strb;
  } pending_t;

  port_state st;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  logic [5:0] r_id;
  bit r_busy = 1'b0;
  bit b_busy = 1'b0;
  logic [5:0] b_id;
  bit was_in_reset = 1'b0;
  w_beat_t early_beats[$];  // taken while no AW was open
  pending_t pending_data[int][$];  // by write ID, until the B response is taken
  longint r_next_cycle = 0;

  initial st = port(PORT);

  logic prev_arvalid, prev_arready, prev_awvalid, prev_awready, prev_wvalid, prev_wready;
  logic [65:0] prev_ar, prev_aw;  // id, address, len, size, burst, cache, prot
  logic [288:0] prev_w;

  function automatic void error(string message);
    st.protocol_errors++;
    $error("[axi port %0d] cycle %0d: %s", PORT, cycle, message);
    if (st.protocol_errors >= 200)
      $fatal(1, "axi port %0d stopped after %0d protocol errors", PORT, st.protocol_errors);
  endfunction

  function automatic int outstanding();
    return reads.size() + writes.size() + responses.size() + (early_beats.size() != 0 ? 1 : 0);
  endfunction

  function automatic int percent(int value);
    return st.fixed_latency > 0 ? 1 : ($urandom_range(99) < value);
  endfunction

  function automatic longint latency();
    if (st.fixed_latency > 0) return st.fixed_latency;
    return $urandom_range(st.latency_max, st.latency_min);
  endfunction

  function automatic longint unsigned beat_addr(burst_t burst, int beat);
    return (longint'(burst.addr) & ~longint'(31)) + 32 * beat;
  endfunction

  function automatic void check_address(string channel, logic [5:0] id, logic [39:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot, int ids);
    longint unsigned first = longint'(addr) & ~longint'(31);
    longint unsigned last = first + 32 * (longint'(len) + 1) - 1;

    if (id >= ids) error($sformatf("%s id %0d out of range", channel, id));
    if (len > 15) error($sformatf("%s length %0d beats", channel, len + 1));
    if (size != 3'd5) error($sformatf("%s size %0d", channel, size));
    if (burst != 2'b01) error($sformatf("%s burst type %0d", channel, burst));
    if (cache != 4'b0010) error($sformatf("%s cache %b", channel, cache));
    if (prot != 3'd0) error($sformatf("%s prot %0d", channel, prot));
    if ((first >> 12) != (last >> 12))
      error($sformatf("%s burst at 0x%0h, %0d beats, crosses 4 KiB", channel, addr, len + 1));
  endfunction

  function automatic int find_read(logic [5:0] id);
    foreach (reads[i]) if (reads[i].id == id) return i;
    return -1;
  endfunction

  function automatic bit write_id_busy(logic [5:0] id);
    foreach (writes[i]) if (writes[i].id == id) return 1'b1;
    foreach (responses[i]) if (responses[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void note_error(logic [1:0] resp, logic [39:0] addr, bit write);
    if (resp == 2'b00 || st.first_error_cycle >= 0) return;
    st.first_error_cycle = cycle;
    st.first_error_addr = addr;
    st.first_error_write = write;
    st.reads_at_first_error = reads.size();
  endfunction

  // HANDSHAKE CHECKS
  function automatic void check_stable();
    if (prev_arvalid && !prev_arready && (!arvalid || prev_ar != {arid, araddr, arlen, arsize, arburst, arcache, arprot}))
      error($sformatf(
            "AR changed or dropped before its handshake: id %0d addr 0x%0h len %0d became valid %0d id %0d addr 0x%0h len %0d",
            prev_ar[65:60],
            prev_ar[59:20],
            prev_ar[19:12],
            arvalid,
            arid,
            araddr,
            arlen
            ));
    if (prev_awvalid && !prev_awready && (!awvalid || prev_aw != {awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
      error($sformatf(
            "AW changed or dropped before its handshake: id %0d addr 0x%0h len %0d became valid %0d id %0d addr 0x%0h len %0d",
            prev_aw[65:60],
            prev_aw[59:20],
            prev_aw[19:12],
            awvalid,
            awid,
            awaddr,
            awlen
            ));
    if (prev_wvalid && !prev_wready && (!wvalid || prev_w != {wdata, wstrb, wlast}))
      error("W changed or dropped before its handshake");
  endfunction

  // READ ADDRESS
  function automatic bit overlaps(burst_t write, longint unsigned first, longint unsigned last);
    longint unsigned write_first = beat_addr(write, 0);
    longint unsigned write_last = beat_addr(write, int'(write.len)) + 31;

    return first <= write_last && write_first <= last;
  endfunction

  function automatic void check_read_order(logic [39:0] addr, logic [7:0] len);
    longint unsigned first = longint'(addr) & ~longint'(31);
    longint unsigned last = first + 32 * (longint'(len) + 1) - 1;
    bit open = 1'b0;

    foreach (writes[i]) open |= overlaps(writes[i], first, last);
    foreach (responses[i]) open |= overlaps(responses[i], first, last);
    if (!open) return;
    if (st.reads_over_open_writes == 0) st.first_read_over_open_write = cycle;
    st.reads_over_open_writes++;
  endfunction

  function automatic void accept_ar();
    burst_t burst;

    check_address("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot, READ_IDS);
    if (find_read(arid) >= 0) error($sformatf("AR id %0d reused while outstanding", arid));
    check_read_order(araddr, arlen);
    burst = '{
        id: arid,
        addr: araddr,
        len: arlen,
        beat: 0,
        ready: cycle + latency() + (st.delayed(araddr) ? st.read_delay : 0),
        resp: 2'b00
    };
    reads.push_back(burst);
    st.ar_log.push_back(araddr);
    st.last_ar_cycle = cycle;
    if (longint'(araddr) >= st.measure_low && longint'(araddr) < st.measure_high && st.measure_first_ar < 0)
      st.measure_first_ar = cycle;
  endfunction

  // READ DATA
  function automatic void complete_r();
    int index = find_read(r_id);
    burst_t burst;
    logic [1:0] resp;

    if (index < 0) begin
      error("R handshake without a burst");
      return;
    end
    burst = reads[index];
    resp  = memory::window_resp(beat_addr(burst, burst.beat));
    note_error(resp, burst.addr, 1'b0);
    if (longint'(burst.addr) >= st.measure_low && longint'(burst.addr) < st.measure_high) begin
      st.measure_beats++;
      st.measure_last_r = cycle;
    end
    burst.beat++;
    if (burst.beat > burst.len) begin
      reads.delete(index);
      st.reads_done++;
      st.read_end_cycle[longint'(burst.addr)] = cycle;
    end else begin
      reads[index] = burst;
    end
  endfunction

  function automatic void present_r();
    int choices[$];
    int pick = -1;

    if (cycle < r_next_cycle) begin
      rvalid <= 1'b0;
      return;
    end
    if (!percent(st.r_valid_percent)) begin
      rvalid <= 1'b0;
      return;
    end
    foreach (reads[i]) if (reads[i].ready <= cycle && !st.held(reads[i].addr)) choices.push_back(i);
    if (choices.size() == 0) begin
      rvalid <= 1'b0;
      return;
    end
    if (st.interleave && st.fixed_latency == 0) begin
      pick = choices[$urandom_range(choices.size()-1)];
    end else begin
      foreach (choices[i]) if (reads[choices[i]].beat != 0) pick = choices[i];
      if (pick < 0) pick = st.r_newest_first ? choices[$] : choices[0];
    end
    r_id   = reads[pick].id;
    r_busy = 1'b1;
    if (st.r_gap > 1) r_next_cycle = cycle + st.r_gap;
    rvalid <= 1'b1;
    rid <= reads[pick].id;
    rdata <= memory::read_beat(beat_addr(reads[pick], reads[pick].beat));
    rresp <= memory::window_resp(beat_addr(reads[pick], reads[pick].beat));
    rlast <= reads[pick].beat == reads[pick].len;
  endfunction

  // WRITE ADDRESS AND DATA
  function automatic void accept_aw();
    burst_t burst;
    logic [1:0] resp = 2'b00;

    check_address("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot, WRITE_IDS);
    if (write_id_busy(awid)) error($sformatf("AW id %0d reused while outstanding", awid));
    burst = '{id: awid, addr: awaddr, len: awlen, beat: 0, ready: 0, resp: 2'b00};
    for (int beat = 0; beat <= int'(awlen); beat++) begin
      logic [1:0] beat_resp = memory::window_resp(beat_addr(burst, beat));
      if (beat_resp > resp) resp = beat_resp;
    end
    burst.resp = resp;
    writes.push_back(burst);
    st.last_aw_cycle = cycle;

    // beats taken ahead of this address belong to it
    if (early_beats.size() != 0 && writes.size() != 1)
      error("W beats taken ahead of an AW while another burst was open");
    foreach (early_beats[i]) begin
      if (writes.size() == 0) begin
        error($sformatf("%0d W beats ahead of an AW of %0d beats", early_beats.size(), awlen + 1));
        break;
      end
      take_w(early_beats[i].data, early_beats[i].strb, early_beats[i].last, early_beats[i].at);
    end
    early_beats.delete();
  endfunction

  function automatic void take_w(logic [255:0] data, logic [31:0] strb, logic last, longint at);
    burst_t burst = writes[0];
    longint unsigned addr = beat_addr(burst, burst.beat);

    if (last != (burst.beat == burst.len))
      error($sformatf("WLAST %0d on beat %0d of a %0d-beat burst", last, burst.beat, burst.len + 1
            ));
    if (burst.beat == 0 && (strb & ((32'd1 << burst.addr[4:0]) - 1)) != 0)
      error($sformatf("WSTRB 0x%08h below the start address 0x%0h", strb, burst.addr));
    if (st.failed && strb != 0) error("W beat with a nonzero WSTRB after the job failed");
    st.w_beats++;
    if (strb != 0) begin
      st.last_data_cycle = at;
      if (memory::window_resp(addr) == 2'b00) begin
        if (st.commit_at_b) pending_data[int'(burst.id)].push_back('{addr, data, strb});
        else memory::write_beat(addr, data, strb);
        st.written[addr>>5] = 1'b1;
      end
    end
    burst.beat++;
    if (burst.beat > burst.len) begin
      void'(writes.pop_front());
      burst.ready = cycle + (st.b_latency > 0 ? st.b_latency : latency()) + st.b_delay;
      responses.push_back(burst);
    end else begin
      writes[0] = burst;
    end
  endfunction

  // A beat with no open burst waits for its AW, which the subordinate holds back in the aw_wait modes.
  function automatic void accept_w();
    if (writes.size() == 0) begin
      early_beats.push_back('{data: wdata, strb: wstrb, last: wlast, at: cycle});
      st.early_w_beats++;
      return;
    end
    take_w(wdata, wstrb, wlast, cycle);
  endfunction

  function automatic bit early_burst_complete();
    return early_beats.size() != 0 && early_beats[$].last;
  endfunction

  // WRITE RESPONSE
  function automatic void complete_b();
    foreach (responses[i]) begin
      if (responses[i].id == b_id) begin
        note_error(responses[i].resp, responses[i].addr, 1'b1);
        if (pending_data.exists(int'(b_id))) begin
          pending_t beats[$] = pending_data[int'(b_id)];

          foreach (beats[k]) memory::write_beat(beats[k].addr, beats[k].data, beats[k].strb);
          pending_data.delete(int'(b_id));
        end
        st.last_b_cycle = cycle;
        responses.delete(i);
        st.writes_done++;
        return;
      end
    end
    error("B handshake without a burst");
  endfunction

  function automatic void present_b();
    int choices[$];
    int pick;

    if (!percent(st.b_valid_percent)) begin
      bvalid <= 1'b0;
      return;
    end
    foreach (responses[i])
    if (responses[i].ready <= cycle && !st.held(responses[i].addr)) choices.push_back(i);
    if (choices.size() == 0) begin
      bvalid <= 1'b0;
      return;
    end
    pick = st.interleave && st.fixed_latency == 0 ? choices[$urandom_range(choices.size()-1)] :
        choices[0];
    b_id = responses[pick].id;
    b_busy = 1'b1;
    bvalid <= 1'b1;
    bid <= responses[pick].id;
    bresp <= responses[pick].resp;
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk) begin
    if (!rst_n) begin
      if (was_in_reset && (arvalid || awvalid || wvalid || rready || bready))
        error("VALID or READY output high during reset");
      was_in_reset = 1'b1;
      reads.delete();
      writes.delete();
      responses.delete();
      early_beats.delete();
      pending_data.delete();
      r_next_cycle = 0;
      r_busy = 1'b0;
      b_busy = 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      prev_arvalid <= 1'b0;
      prev_awvalid <= 1'b0;
      prev_wvalid <= 1'b0;
    end else begin
      was_in_reset = 1'b0;
      check_stable();

      if (st.failed && awvalid) error("AW issued after the job failed");
      if (wvalid && writes.size() == 0 && !awvalid) error("W beat sent before its AW was issued");
      if (awvalid && !(prev_awvalid && !prev_awready)) st.last_aw_offer_cycle = cycle;

      if (wvalid && wready) accept_w();
      if (awvalid && awready) accept_aw();
      if (arvalid && arready) accept_ar();

      if (r_busy && rready) begin
        complete_r();
        r_busy = 1'b0;
      end
      if (!r_busy) present_r();

      if (b_busy && bready) begin
        complete_b();
        b_busy = 1'b0;
      end
      if (!b_busy) present_b();

      arready <= percent(st.ar_ready_percent);
      case (st.aw_wait)
        AW_AFTER_FIRST_W: begin
          awready <= percent(st.aw_ready_percent) && early_beats.size() != 0;
          wready  <= (writes.size() != 0 || early_beats.size() == 0) && percent(st.w_ready_percent);
        end
        AW_AFTER_LAST_W: begin
          awready <= percent(st.aw_ready_percent) && early_burst_complete();
          wready  <= (writes.size() != 0 || !early_burst_complete()) && percent(st.w_ready_percent);
        end
        default: begin
          awready <= percent(st.aw_ready_percent);
          wready  <= writes.size() != 0 && percent(st.w_ready_percent);
        end
      endcase

      prev_arvalid <= arvalid;
      prev_arready <= arready;
      prev_ar <= {arid, araddr, arlen, arsize, arburst, arcache, arprot};
      prev_awvalid <= awvalid;
      prev_awready <= awready;
      prev_aw <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      prev_wvalid <= wvalid;
      prev_wready <= wready;
      prev_w <= {wdata, wstrb, wlast};
    end
    st.outstanding = outstanding();
    st.reads_outstanding = reads.size();
  end

endmodule
