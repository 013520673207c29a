// SKIP MODE AND SLICE ORDER CODES
localparam int SKIP_MODE_AUTO = 0;
localparam int SKIP_MODE_A = 1;
localparam int SKIP_MODE_W = 2;
localparam int ORDER_AUTO = 0;
localparam int ORDER_MERGED = 1;
localparam int ORDER_HIGH_FIRST = 2;

// TEST STATE
longint unsigned ring_base[INSTANCES];
int ring_size[INSTANCES];
int ring_head[INSTANCES];
int model_layers[INSTANCES];
int model_code[INSTANCES];
int model_sub_code[INSTANCES];
longint unsigned model_err_addr[INSTANCES];
int model_head[INSTANCES];
longint doorbell_cycle[INSTANCES];
int job_tail[INSTANCES];

// CHECKS
function automatic void fail(string message);
  /*verilator no_inline_task*/
  check::fail(message);
endfunction

function automatic void check_value(string what, longint seen, longint expected);
  /*verilator no_inline_task*/
  check::equal(what, seen, expected);
endfunction

function automatic int total_errors();
  /*verilator no_inline_task*/
  int total = error_count;

  for (int i = 0; i < INSTANCES; i++) begin
    port_state st = port(i);
    total += st.protocol_errors;
  end
  total += g_inst[0].u_host.protocol_errors + g_second.protocol_errors();
  total += jnp_sva_pkg::failures;
  return total;
endfunction

task automatic finish_test();
  int total = total_errors();

  repeat (4) @(posedge clk);
  $display("TEST CYCLES %s: %0d", test_name, cycle);
  if (total == 0) $display("TEST PASSED %s", test_name);
  else $display("TEST FAILED %s: %0d errors", test_name, total);
  $finish;
endtask

// REGISTER ACCESS
// Register accesses and job ends go through one server process per instance, which keeps each call site small.
task automatic reg_server(int inst);
  forever begin
    reg_request_t request;
    logic [31:0] read_data = '0;
    logic [1:0] resp;

    @(posedge clk);
    if (reg_requests[inst].size() == 0) continue;
    request = reg_requests[inst].pop_front();
    if (inst == 0) begin
      if (request.write) g_inst[0].u_host.reg_write(request.addr, request.data, request.strb, resp);
      else g_inst[0].u_host.reg_read(request.addr, read_data, resp);
    end else begin
      if (request.write) g_second.reg_write(request.addr, request.data, request.strb, resp);
      else g_second.reg_read(request.addr, read_data, resp);
    end
    reg_results[request.tag] = {read_data, resp};
  end
endtask

task automatic reg_write_resp(int inst, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                              output logic [1:0] resp);
  logic [31:0] unused;

  host::access (inst, 1'b1, addr, data, strb, unused, resp);
endtask

task automatic reg_read_resp(int inst, logic [11:0] addr, output logic [31:0] data,
                             output logic [1:0] resp);
  host::access (inst, 1'b0, addr, '0, '0, data, resp);
endtask

task automatic reg_write(int inst, logic [11:0] addr, logic [31:0] data);
  /*verilator no_inline_task*/
  host::write(inst, addr, data);
endtask

task automatic reg_read(int inst, logic [11:0] addr, output logic [31:0] data);
  /*verilator no_inline_task*/
  host::read(inst, addr, data);
endtask

task automatic reg_expect(int inst, logic [11:0] addr, logic [31:0] expected,
                          logic [31:0] mask = '1);
  /*verilator no_inline_task*/
  host::expect_value(inst, addr, expected, mask);
endtask

function automatic longint last_write_cycle(int inst);
  /*verilator no_inline_task*/
  return inst == 0 ? g_inst[0].u_host.last_write_cycle : g_second.last_write_cycle();
endfunction

task automatic read_counter64(int inst, logic [11:0] low_addr, output longint unsigned value);
  /*verilator no_inline_task*/
  logic [31:0] low;
  logic [31:0] high;

  reg_read(inst, low_addr, low);
  reg_read(inst, low_addr + 12'h4, high);
  value = {high, low};
endtask

// BACKDOOR
`ifdef VERILATOR
// A Verilator build inlines every task at each of its call sites, and one scratchpad backdoor
// call expands to thousands of lines. There the backdoor is served by one process per instance,
// a few delta cycles after the call but in the same time step.
typedef enum int {
  SPAD_WRITE,
  SPAD_READ,
  SPAD_FLIP,
  ACC_FLIP
} backdoor_kind_t;

typedef struct {
  backdoor_kind_t kind;
  int             index;
  int             bit_index;
  logic [127:0]   data;
} backdoor_request_t;

backdoor_request_t backdoor_requests[INSTANCES][$];
logic [127:0] backdoor_result[INSTANCES];
int backdoor_issued[INSTANCES] = '{default: 0};
int backdoor_served[INSTANCES] = '{default: 0};

task automatic backdoor_call(int inst, backdoor_kind_t kind, int index, int bit_index,
                             inout logic [127:0] data);
  int ticket = backdoor_issued[inst];

  backdoor_requests[inst].push_back('{kind, index, bit_index, data});
  backdoor_issued[inst] = ticket + 1;
  wait (backdoor_served[inst] > ticket);
  data = backdoor_result[inst];
endtask

task automatic backdoor_server(int inst);
  forever begin
    backdoor_request_t request;
    logic [127:0] data;

    wait (backdoor_served[inst] != backdoor_issued[inst]);
    request = backdoor_requests[inst].pop_front();
    data = request.data;
    case (request.kind)
      SPAD_WRITE: begin
        if (inst == 0) g_inst[0].u_dut.u_spad.backdoor_write(request.index, data);
        else g_second.spad_backdoor_write(request.index, data);
      end
      SPAD_READ: begin
        if (inst == 0) g_inst[0].u_dut.u_spad.backdoor_read(request.index, data);
        else g_second.spad_backdoor_read(request.index, data);
      end
      SPAD_FLIP: begin
        if (inst == 0) g_inst[0].u_dut.u_spad.backdoor_flip(request.index, request.bit_index);
        else g_second.spad_backdoor_flip(request.index, request.bit_index);
      end
      default: begin
        if (inst == 0) g_inst[0].u_dut.u_acc.backdoor_flip(request.index, request.bit_index);
        else g_second.acc_backdoor_flip(request.index, request.bit_index);
      end
    endcase
    backdoor_result[inst] = data;
    backdoor_served[inst]++;
  end
endtask

task automatic spad_backdoor_write(int inst, int waddr, logic [127:0] data);
  backdoor_call(inst, SPAD_WRITE, waddr, 0, data);
endtask

task automatic spad_backdoor_read(int inst, int waddr, output logic [127:0] data);
  data = '0;
  backdoor_call(inst, SPAD_READ, waddr, 0, data);
endtask

task automatic spad_backdoor_flip(int inst, int waddr, int bit_index);
  logic [127:0] data = '0;

  backdoor_call(inst, SPAD_FLIP, waddr, bit_index, data);
endtask

task automatic acc_backdoor_flip(int inst, int word_index, int bit_index);
  logic [127:0] data = '0;

  backdoor_call(inst, ACC_FLIP, word_index, bit_index, data);
endtask
`else
task automatic spad_backdoor_write(int inst, int waddr, logic [127:0] data);
  if (inst == 0) g_inst[0].u_dut.u_spad.backdoor_write(waddr, data);
  else g_second.spad_backdoor_write(waddr, data);
endtask

task automatic spad_backdoor_read(int inst, int waddr, output logic [127:0] data);
  if (inst == 0) g_inst[0].u_dut.u_spad.backdoor_read(waddr, data);
  else g_second.spad_backdoor_read(waddr, data);
endtask

task automatic spad_backdoor_flip(int inst, int waddr, int bit_index);
  if (inst == 0) g_inst[0].u_dut.u_spad.backdoor_flip(waddr, bit_index);
  else g_second.spad_backdoor_flip(waddr, bit_index);
endtask

task automatic acc_backdoor_flip(int inst, int word_index, int bit_index);
  if (inst == 0) g_inst[0].u_dut.u_acc.backdoor_flip(word_index, bit_index);
  else g_second.acc_backdoor_flip(word_index, bit_index);
endtask
`endif

// RESET
task automatic reset_instance(int inst, int cycles = 8);
  port_state st = port(inst);

  @(posedge clk);
  rst_n[inst] <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n[inst] <= 1'b1;
  @(posedge clk);
  jnp_dpi_spad_clear(inst);
  irq_rise_cycle[inst]   = -1;
  fault_rise_cycle[inst] = -1;
  st.clear_job_state();
  ring_head[inst] = 0;
endtask

task automatic wait_init_done(int inst);
  logic [31:0] status;
  longint start = cycle;

  do begin
    reg_read(inst, REG_STATUS, status);
    if (cycle - start > SPAD_INIT_CYCLES + 400) begin
      fail($sformatf("instance %0d: INIT_DONE still 0 after %0d cycles", inst + 1, cycle - start));
      return;
    end
  end while (!(status & STATUS_INIT_DONE));
endtask

task automatic reset_all();
  fork
    reset_instance(0);
    if (INSTANCES > 1) reset_instance(1);
  join
  fork
    wait_init_done(0);
    if (INSTANCES > 1) wait_init_done(1);
  join
endtask

// EXTERNAL MEMORY AND LAYER PLACEMENT
function automatic longint unsigned region_base(int inst);
  return placement::region_base(inst);
endfunction

function automatic longint unsigned ext_alloc(int inst, longint unsigned bytes,
                                              bit misalign = 1'b1);
  return placement::ext_alloc(inst, bytes, misalign);
endfunction

function automatic void put_random(longint unsigned addr, int bytes);
  placement::put_random(addr, bytes);
endfunction

function automatic place_t place_default();
  /*verilator no_inline_task*/
  return placement::defaults();
endfunction

function automatic void place_layer(int inst, ref layer_t layer, input place_t place);
  /*verilator no_inline_task*/
  placement::place_layer(inst, layer, place);
endfunction

// RING
function automatic longint unsigned entry_addr(int inst, int entry);
  /*verilator no_inline_task*/
  return (ring_base[inst] + 256 * longint'(entry)) & ADDR_MASK;
endfunction

function automatic void put_descriptor(int inst, int entry, desc_t words);
  /*verilator no_inline_task*/
  memory::init_words(entry_addr(inst, entry), words);
endfunction

function automatic void put_layer(int inst, int entry, layer_t layer);
  /*verilator no_inline_task*/
  put_descriptor(inst, entry, layout::desc_pack(layer));
endfunction

function automatic void setup_ring(int inst, longint unsigned base, int size);
  ring_base[inst] = base;
  ring_size[inst] = size;
endfunction

// JOBS
localparam longint DETECT_NONE = -1;
localparam longint DETECT_DESCRIPTOR = -2;  // last beat of the failing descriptor
localparam longint DETECT_AXI = -3;  // first error response accepted
localparam longint DETECT_FAULT = -4;  // rise of the fault output

typedef struct packed {
  int              code;          // 0 takes the model's outcome
  int              sub_code;
  longint unsigned err_addr;
  bit              check_addr;
  longint          detect_cycle;  // cycle the error became visible at the ports, or -1
  int              timeout;
  int              later;         // ERR_CODE.LATER, or -1 for no check
  int              other_code;    // a second code the job may fail with first, or 0
  bit              own_counters;  // the test checks the skip and tile counters itself
  bit              irq_cleared;   // the test cleared the job's IRQ_STATUS bit after the end
} expect_t;

typedef struct packed {
  int              state;
  int              code;
  int              sub_code;
  int              later;
  longint unsigned err_addr;
  int              head;
  longint unsigned job_cycles;
  longint          doorbell_cycle;
  longint          end_cycle;
} outcome_t;


function automatic expect_t expect_model();
  /*verilator no_inline_task*/
  expect_t expected;

  expected.code = 0;
  expected.sub_code = 0;
  expected.err_addr = 0;
  expected.check_addr = 1'b0;
  expected.detect_cycle = -1;
  expected.timeout = 200_000;
  expected.later = -1;
  expected.other_code = 0;
  expected.own_counters = 1'b0;
  expected.irq_cleared = 1'b0;
  return expected;
endfunction

function automatic expect_t expect_error(int code, longint unsigned err_addr,
                                         bit check_addr = 1'b1);
  /*verilator no_inline_task*/
  expect_t expected = expect_model();

  expected.code = code;
  expected.err_addr = err_addr;
  expected.check_addr = check_addr;
  return expected;
endfunction

task automatic program_ring(int inst);
  /*verilator no_inline_task*/
  reg_write(inst, REG_RING_BASE_LO, ring_base[inst][31:0]);
  reg_write(inst, REG_RING_BASE_HI, {24'd0, ring_base[inst][39:32]});
  reg_write(inst, REG_RING_SIZE, ring_size[inst]);
  reg_write(inst, REG_IRQ_ENABLE, IRQ_DONE | IRQ_FAILED);
endtask

task automatic start_job(int inst, int tail);
  /*verilator no_inline_task*/
  program_ring(inst);
  ring_doorbell(inst, tail);
endtask

// Rings the doorbell with the ring registers as they stand.
task automatic ring_doorbell(int inst, int tail);
  /*verilator no_inline_task*/
  model_job(inst, tail);
  reg_write(inst, REG_RING_TAIL, tail);
  doorbell_cycle[inst] = last_write_cycle(inst);
endtask

// Runs the job from the ring head to the tail in the model, before the design starts it.
function automatic void model_job(int inst, int tail);
  /*verilator no_inline_task*/
  port_state st = port(inst);
  longint err_addr;
  int code;
  int sub_code;
  int head;

  model_layers[inst] = jnp_dpi_run_job(
      inst,
      longint'(ring_base[inst]),
      ring_size[inst],
      ring_head[inst],
      tail,
      code,
      sub_code,
      err_addr,
      head
  );
  model_code[inst] = code;
  model_sub_code[inst] = sub_code;
  model_err_addr[inst] = err_addr;
  model_head[inst] = head;
  job_tail[inst] = tail;
  st.clear_job_state();
endfunction

// Compares every beat that the design or the model stored during the job.
task automatic compare_memory(int inst, string what);
  bit checked[longint unsigned];
  port_state st = port(inst);
  int count = jnp_dpi_dirty_snapshot(inst);
  int mismatches = 0;

  for (int k = 0; k < count; k++) checked[longint'(jnp_dpi_dirty_addr(k))>>5] = 1'b1;
  foreach (st.written[key]) checked[key] = 1'b1;
  foreach (checked[key]) begin
    bit [255:0] expected;
    bit [255:0] seen = memory::read_beat(key << 5);

    jnp_dpi_mem_read_beat(longint'(key << 5), expected);
    if (seen != expected) begin
      mismatches++;
      if (mismatches <= 4) begin
        for (int b = 0; b < 32; b++) begin
          if (seen[8*b+:8] != expected[8*b+:8]) begin
            fail($sformatf(
                 "instance %0d %s: memory byte 0x%0h is 0x%02h, expected 0x%02h",
                 inst + 1,
                 what,
                 (key << 5) + b,
                 seen[8*b+:8],
                 expected[8*b+:8]
                 ));
            break;
          end
        end
      end
    end
  end
  if (mismatches)
    fail(
        $sformatf(
        "instance %0d %s: %0d of %0d stored beats differ", inst + 1, what, mismatches, checked.num()
        ));
endtask

// A failed job leaves memory undefined where either side stored, so the model takes the design's bytes.
function automatic void resync_memory(int inst);
  port_state st = port(inst);
  int count = jnp_dpi_dirty_snapshot(inst);

  for (int k = 0; k < count; k++) memory::sync_beat_to_model(longint'(jnp_dpi_dirty_addr(k)));
  foreach (st.written[key]) memory::sync_beat_to_model(key << 5);
  jnp_dpi_dirty_clear(inst);
endfunction

// Compares a scratchpad region of the design with the model through the backdoor.
task automatic compare_spad(int inst, int byte_addr, int words, string what);
  int mismatches = 0;

  for (int w = byte_addr / 16; w < byte_addr / 16 + words; w++) begin
    logic [127:0] seen;
    bit   [127:0] expected;

    spad_backdoor_read(inst, w, seen);
    jnp_dpi_spad_read_word(inst, w, expected);
    if (seen !== expected) begin
      mismatches++;
      if (mismatches <= 4)
        fail($sformatf(
             "instance %0d %s: scratchpad word %0d is 0x%032h, expected 0x%032h",
             inst + 1,
             what,
             w,
             seen,
             expected
             ));
    end
  end
  if (mismatches)
    fail($sformatf(
         "instance %0d %s: %0d of %0d scratchpad words differ", inst + 1, what, mismatches, words));
endtask

task automatic check_ring_fetches(int inst, int head, int tail);
  port_state st = port(inst);

  foreach (st.ar_log[i]) begin
    longint unsigned addr = st.ar_log[i];
    longint unsigned offset = (addr - ring_base[inst]) & ADDR_MASK;
    int entry;
    bit in_job;

    if (offset >= 256 * longint'(ring_size[inst])) continue;
    entry  = int'(offset / 256);
    in_job = head < tail ? (entry >= head && entry < tail) : (entry >= head || entry < tail);
    if (!in_job)
      fail($sformatf(
           "instance %0d: ring entry %0d fetched outside head %0d to tail %0d",
           inst + 1,
           entry,
           head,
           tail
           ));
  end
endtask

// UNITS AND REGISTERS AFTER A JOB
localparam int QUIET_CYCLES = 256;
localparam string UNIT_NAMES[7] = '{"vpu", "acc", "pe_array", "dist", "monitor", "seq", "dma"};

// The specification has no idle flag per unit, so the testbench reads the idle outputs on the top's interfaces.
function automatic logic [6:0] unit_idle(int inst);
  if (inst == 0)
    return {
      g_inst[0].u_dut.dma_if.idle,
      g_inst[0].u_dut.ctl_if.seq_idle,
      g_inst[0].u_dut.ctl_if.monitor_idle,
      g_inst[0].u_dut.ctl_if.dist_idle,
      g_inst[0].u_dut.ctl_if.pe_idle,
      g_inst[0].u_dut.ctl_if.acc_idle,
      g_inst[0].u_dut.ctl_if.vpu_idle
    };
  return g_second.unit_idle();
endfunction

function automatic void check_units_idle(int inst, logic [6:0] idle, string what);
  for (int unit = 0; unit < 7; unit++)
  if (idle[unit] !== 1'b1)
    fail($sformatf("instance %0d %s: %s not idle", inst + 1, what, UNIT_NAMES[unit]));
endfunction

// Compares irq and fault with the registers they are defined by, when the registers hold still.
task automatic check_output_pins(int inst, string what);
  logic [31:0] enable;
  logic [31:0] status;
  logic [31:0] status_again;
  logic [31:0] faults;
  logic [31:0] faults_again;
  logic irq_seen;
  logic fault_seen;

  reg_read(inst, REG_IRQ_ENABLE, enable);
  reg_read(inst, REG_IRQ_STATUS, status);
  reg_read(inst, REG_FAULT_STATUS, faults);
  irq_seen   = irq[inst];
  fault_seen = fault[inst];
  reg_read(inst, REG_IRQ_STATUS, status_again);
  reg_read(inst, REG_FAULT_STATUS, faults_again);
  if (status == status_again && irq_seen !== |(status & enable))
    fail($sformatf(
         "instance %0d %s: irq %b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h",
         inst + 1,
         what,
         irq_seen,
         status,
         enable
         ));
  if (faults == faults_again && fault_seen !== |faults)
    fail($sformatf(
         "instance %0d %s: fault %b with FAULT_STATUS 0x%0h", inst + 1, what, fault_seen, faults));
endtask

// After a failure the block must stay still: no unit busy, no AXI request, no counter or monitor register moving.
task automatic check_failed_quiet(int inst, outcome_t outcome, logic [6:0] idle_at_end,
                                  string what);
  logic [11:0] watched[$] = '{
      REG_STATUS,
      REG_ERR_CODE,
      REG_ERR_ADDR_LO,
      REG_ERR_ADDR_HI,
      REG_RING_HEAD,
      REG_JOB_CYCLES_LO,
      REG_SKIP_ACT_LO,
      REG_SKIP_WGT_LO,
      REG_TILES_MODE_A,
      REG_TILES_MODE_W,
      REG_TILES_MERGED,
      REG_TILES_HIGH_FIRST,
      REG_GROUPS_DROPPED,
      REG_MONITOR_ZEROS_ACT,
      REG_MONITOR_ZEROS_WGT,
      REG_MONITOR_ESTIMATE_A,
      REG_MONITOR_ESTIMATE_W,
      REG_MONITOR_SUPER_TILE
  };
  logic [31:0] first[$];
  logic [31:0] value;
  port_state st = port(inst);

  check_units_idle(inst, idle_at_end, {what, ", at the interrupt"});
  reg_expect(inst, REG_IRQ_STATUS, 0, IRQ_DONE);
  check_output_pins(inst, {what, ", after the failure"});
  foreach (watched[i]) begin
    reg_read(inst, watched[i], value);
    first.push_back(value);
  end
  repeat (QUIET_CYCLES) @(posedge clk);
  foreach (watched[i]) begin
    reg_read(inst, watched[i], value);
    if (value !== first[i])
      fail($sformatf(
           "instance %0d %s: register 0x%03h moved from 0x%0h to 0x%0h after the failure",
           inst + 1,
           what,
           watched[i],
           first[i],
           value
           ));
  end
  check_units_idle(inst, unit_idle(inst), {what, ", after the failure"});
  if (st.last_ar_cycle >= outcome.end_cycle)
    fail($sformatf(
         "instance %0d %s: AR at cycle %0d after the failure at %0d",
         inst + 1,
         what,
         st.last_ar_cycle,
         outcome.end_cycle
         ));
  if (st.last_aw_cycle >= outcome.end_cycle)
    fail($sformatf(
         "instance %0d %s: AW at cycle %0d after the failure at %0d",
         inst + 1,
         what,
         st.last_aw_cycle,
         outcome.end_cycle
         ));
  if (st.outstanding != 0)
    fail($sformatf(
         "instance %0d %s: %0d bursts outstanding after the failure", inst + 1, what, st.outstanding
         ));
endtask

// SKIP AND TILE COUNTERS
import "DPI-C" function int jnp_dpi_modes_check(
  input int inst,
  input int margin,
  input int threshold,
  input longint tiles_a,
  input longint tiles_w,
  input longint merged,
  input longint high_first,
  input longint skip_act,
  input longint skip_wgt,
  input longint zeros_act,
  input longint zeros_wgt,
  input longint estimate_a,
  input longint estimate_w,
  input longint super_tile,
  input longint dropped
);
import "DPI-C" function string jnp_dpi_modes_text();
import "DPI-C" function int jnp_dpi_modes_may_drop(input int inst);

// The model runs the monitor's choice over every layer of the job and must reproduce every counter. Where
// it drops groups, SKIP_ACT and SKIP_WGT need only lie within the range that the model gives.
task automatic check_mode_counters(int inst, string what);
  longint unsigned skip_act;
  longint unsigned skip_wgt;
  logic [31:0] value[10];
  logic [11:0] addresses[10] = '{
      REG_TILES_MODE_A,
      REG_TILES_MODE_W,
      REG_TILES_MERGED,
      REG_TILES_HIGH_FIRST,
      REG_MONITOR_ZEROS_ACT,
      REG_MONITOR_ZEROS_WGT,
      REG_MONITOR_ESTIMATE_A,
      REG_MONITOR_ESTIMATE_W,
      REG_MONITOR_SUPER_TILE,
      REG_GROUPS_DROPPED
  };
  logic [31:0] margin;
  logic [31:0] threshold;
  int match;

  read_counter64(inst, REG_SKIP_ACT_LO, skip_act);
  read_counter64(inst, REG_SKIP_WGT_LO, skip_wgt);
  foreach (addresses[i]) reg_read(inst, addresses[i], value[i]);
  reg_read(inst, REG_MONITOR_MARGIN, margin);
  reg_read(inst, REG_MONITOR_THRESHOLD, threshold);
  if (!jnp_dpi_modes_may_drop(inst))
    check_value($sformatf("instance %0d %s: GROUPS_DROPPED without speculation", inst + 1, what),
                value[9], 0);
  match = jnp_dpi_modes_check(
      inst,
      margin[7:0],
      threshold[15:0],
      value[0],
      value[1],
      value[2],
      value[3],
      skip_act,
      skip_wgt,
      value[4],
      value[5],
      value[6],
      value[7],
      value[8],
      value[9]
  );
  if (match < 0)
    fail($sformatf("instance %0d %s: the model cannot enumerate the mode choices", inst + 1, what));
  else if (match == 0)
    fail($sformatf(
         {
           "instance %0d %s: tiles A %0d W %0d merged %0d high-first %0d, skipped %0d/%0d, monitor zeros ",
           "%0d/%0d estimates %0d/%0d super-tile 0x%0h, dropped %0d match no choice of the model, ",
           "nearest %s"
         },
         inst + 1,
         what,
         value[0],
         value[1],
         value[2],
         value[3],
         skip_act,
         skip_wgt,
         value[4],
         value[5],
         value[6],
         value[7],
         value[8],
         value[9],
         jnp_dpi_modes_text()
         ));
endtask

task automatic check_job_end(int inst, expect_t expected, output outcome_t outcome,
                             input string what);
  logic [31:0] value;
  logic [6:0] idle_at_end;
  longint unsigned cycles;
  int expected_code = expected.code != 0 ? expected.code : model_code[inst];
  int expected_state = expected_code != 0 ? STATE_FAILED : STATE_DONE;
  int expected_head = expected_code != 0 ? job_tail[inst] : model_head[inst];
  port_state st = port(inst);
  longint start = cycle;

  outcome.doorbell_cycle = doorbell_cycle[inst];
  while (irq_rise_cycle[inst] <= doorbell_cycle[inst]) begin
    @(posedge clk);
    if (cycle - start > expected.timeout) begin
      reg_read(inst, REG_STATUS, value);
      fail($sformatf(
           "instance %0d %s: no interrupt %0d cycles after the doorbell (STATUS 0x%0h)",
           inst + 1,
           what,
           expected.timeout,
           value
           ));
      outcome.state = -1;
      return;
    end
  end
  outcome.end_cycle = irq_rise_cycle[inst];
  idle_at_end = unit_idle(inst);

  // outcome registers
  reg_read(inst, REG_STATUS, value);
  outcome.state = value[1:0];
  if (!(value & STATUS_INIT_DONE))
    fail($sformatf("instance %0d %s: INIT_DONE low at job end", inst + 1, what));
  if (value & STATUS_ABORTING)
    fail($sformatf("instance %0d %s: ABORTING high after the job", inst + 1, what));
  reg_read(inst, REG_ERR_CODE, value);
  outcome.code = value[3:0];
  outcome.sub_code = value[15:8];
  outcome.later = value[31:16];
  if (expected.other_code != 0 && outcome.code == expected.other_code) begin
    expected_code = expected.other_code;
    expected.check_addr = 1'b0;
  end
  reg_read(inst, REG_ERR_ADDR_LO, value);
  outcome.err_addr[31:0] = value;
  reg_read(inst, REG_ERR_ADDR_HI, value);
  outcome.err_addr[63:32] = {24'd0, value[7:0]};
  reg_read(inst, REG_RING_HEAD, value);
  outcome.head = value[15:0];
  read_counter64(inst, REG_JOB_CYCLES_LO, cycles);
  outcome.job_cycles = cycles;

  check_value($sformatf("instance %0d %s: STATE", inst + 1, what), outcome.state, expected_state);
  if (outcome.code != expected_code)
    fail($sformatf(
         "instance %0d %s: ERR_CODE code %0d sub-code %0d address 0x%0h, expected code %0d",
         inst + 1,
         what,
         outcome.code,
         outcome.sub_code,
         outcome.err_addr,
         expected_code
         ));
  if (expected.later >= 0)
    check_value($sformatf("instance %0d %s: ERR_CODE.LATER", inst + 1, what), outcome.later,
                expected.later);
  else if (expected_code == 0 || ((expected_code == ERR_DESC_INVALID || expected_code == ERR_WATCHDOG ||
                                     expected_code == ERR_ABORTED) && st.first_error_cycle < 0 &&
                                    fault_rise_cycle[inst] <= doorbell_cycle[inst]))
    check_value($sformatf("instance %0d %s: ERR_CODE.LATER without a second error", inst + 1, what),
                outcome.later, 0);
  if (expected_code == ERR_DESC_INVALID)
    check_value($sformatf("instance %0d %s: ERR_CODE.SUB_CODE", inst + 1, what), outcome.sub_code,
                expected.code != 0 ? expected.sub_code : model_sub_code[inst]);
  if (expected.code == 0 && model_code[inst] != 0)
    check_value($sformatf("instance %0d %s: ERR_ADDR", inst + 1, what), outcome.err_addr,
                model_err_addr[inst]);
  else if (expected.check_addr)
    check_value($sformatf("instance %0d %s: ERR_ADDR", inst + 1, what), outcome.err_addr,
                expected.err_addr);
  if (expected_code == 0)
    check_value($sformatf("instance %0d %s: ERR_ADDR", inst + 1, what), outcome.err_addr, 0);
  check_value($sformatf("instance %0d %s: RING_HEAD", inst + 1, what), outcome.head, expected_head);
  if (expected.irq_cleared) reg_expect(inst, REG_IRQ_STATUS, 0, IRQ_DONE | IRQ_FAILED);
  else
    reg_expect(inst, REG_IRQ_STATUS, expected_state == STATE_DONE ? IRQ_DONE : IRQ_FAILED,
               IRQ_DONE | IRQ_FAILED);

  // JOB_CYCLES runs from the cycle after the doorbell write to the end of BUSY
  if (outcome.job_cycles + 4 < longint'(outcome.end_cycle - outcome.doorbell_cycle) ||
        outcome.job_cycles > longint'(outcome.end_cycle - outcome.doorbell_cycle) + 4)
    fail($sformatf(
         "instance %0d %s: JOB_CYCLES %0d, interrupt %0d cycles after the doorbell",
         inst + 1,
         what,
         outcome.job_cycles,
         outcome.end_cycle - outcome.doorbell_cycle
         ));

  // drain
  if (outstanding_at_irq[inst] != 0)
    fail($sformatf(
         "instance %0d %s: %0d bursts outstanding when the job ended",
         inst + 1,
         what,
         outstanding_at_irq[inst]
         ));
  if (outcome.state == STATE_FAILED) begin
    if (st.last_aw_cycle >= outcome.end_cycle)
      fail($sformatf(
           "instance %0d %s: AW at cycle %0d after the failure at %0d",
           inst + 1,
           what,
           st.last_aw_cycle,
           outcome.end_cycle
           ));
    if (st.last_data_cycle >= outcome.end_cycle)
      fail($sformatf(
           "instance %0d %s: strobed W beat at cycle %0d after the failure at %0d",
           inst + 1,
           what,
           st.last_data_cycle,
           outcome.end_cycle
           ));
    st.failed = 1'b1;
    if (expected.detect_cycle != DETECT_NONE) begin
      longint detect = expected.detect_cycle;
      longint drain;

      case (expected.detect_cycle)
        DETECT_DESCRIPTOR: begin
          longint unsigned addr = expected.code != 0 ? expected.err_addr : model_err_addr[inst];

          if (st.read_end_cycle.exists(longint'(addr))) detect = st.read_end_cycle[longint'(addr)];
          else
            fail($sformatf(
                 "instance %0d %s: descriptor 0x%0h not fetched as one burst", inst + 1, what, addr
                 ));
        end
        DETECT_AXI: detect = st.first_error_cycle;
        DETECT_FAULT: detect = fault_rise_cycle[inst];
        default: ;
      endcase
      drain = outcome.end_cycle - detect;

      $display("DRAIN %s: %0d cycles from detection to FAILED (limit %0d)", what, drain,
               DRAIN_LIMIT);
      if (drain > DRAIN_LIMIT || drain < 0)
        fail($sformatf("instance %0d %s: %0d cycles from detection to FAILED", inst + 1, what, drain
             ));
    end
    check_failed_quiet(inst, outcome, idle_at_end, what);
  end
  check_ring_fetches(inst, ring_head[inst], job_tail[inst]);
  ring_head[inst] = outcome.head;

  // results
  if (outcome.state == STATE_DONE && expected_state == STATE_DONE) begin
    compare_memory(inst, what);
    if (!expected.own_counters) check_mode_counters(inst, what);
  end else begin
    resync_memory(inst);
  end
  reg_write(inst, REG_IRQ_STATUS, IRQ_DONE | IRQ_FAILED);
  check_output_pins(inst, {what, ", after the interrupt was cleared"});
endtask

typedef struct packed {
  int      tag;
  expect_t expected;
} wait_request_t;

wait_request_t wait_requests[INSTANCES][$];
string wait_names[int];
outcome_t wait_results[int];

task automatic wait_job(int inst, expect_t expected, output outcome_t outcome, input string what);
  /*verilator no_inline_task*/
  int tag = next_tag++;

  wait_names[tag] = what;
  wait_requests[inst].push_back('{tag: tag, expected: expected});
  do @(posedge clk); while (!wait_results.exists(tag));
  outcome = wait_results[tag];
  wait_results.delete(tag);
endtask

task automatic job_server(int inst);
  forever begin
    wait_request_t request;
    outcome_t outcome;

    @(posedge clk);
    if (wait_requests[inst].size() == 0) continue;
    request = wait_requests[inst].pop_front();
    check_job_end(inst, request.expected, outcome, wait_names[request.tag]);
    wait_names.delete(request.tag);
    wait_results[request.tag] = outcome;
  end
endtask

task automatic run_job(int inst, int tail, expect_t expected, output outcome_t outcome,
                       input string what);
  /*verilator no_inline_task*/
  start_job(inst, tail);
  wait_job(inst, expected, outcome, what);
endtask

// Runs one layer as a job of one entry at the ring head.
task automatic run_layer(int inst, layer_t layer, string what, output outcome_t outcome);
  /*verilator no_inline_task*/
  int entry = ring_head[inst];

  layer.last = 1'b1;
  put_layer(inst, entry, layer);
  run_job(inst, (entry + 1) % ring_size[inst], expect_model(), outcome, what);
endtask

function automatic string layer_text(layer_t layer);
  /*verilator no_inline_task*/
  return $sformatf(
      {
        "type %0d a%0d w%0d o%0d %0dx%0dx%0d to %0d k%0dx%0d s%0d pad %0d/%0d/%0d/%0d out %0dx%0d",
        " relu %0d table %0d bias %0d pool %0d/%0d/%0d"
      },
      layer.layer_type,
      prec_bits(
          layer.act_prec
      ),
      prec_bits(
          layer.wgt_prec
      ),
      prec_bits(
          layer.out_prec
      ),
      layer.in_h,
      layer.in_w,
      layer.in_c,
      layer.out_c,
      layer.kernel_h,
      layer.kernel_w,
      layer.stride,
      layer.pad_top,
      layer.pad_bottom,
      layer.pad_left,
      layer.pad_right,
      layer.out_h,
      layer.out_w,
      layer.relu_en,
      layer.table_en,
      layer.bias_en,
      layer.pool_mode,
      layer.pool_size,
      layer.pool_stride
  );
endfunction

// Places and runs a single-layer job, then reports the layer on a mismatch.
task automatic run_placed_layer(int inst, layer_t layer, place_t place, string what);
  /*verilator no_inline_task*/
  outcome_t outcome;
  int errors_before = total_errors();

  place_layer(inst, layer, place);
  run_layer(inst, layer, what, outcome);
  $display("LAYER %s: %s, %0d cycles", what, layer_text(layer), outcome.job_cycles);
  if (total_errors() != errors_before) $display("LAYER %s failed: %s", what, layer_text(layer));
endtask

// TEST DISPATCH
task automatic run_test(string name);
  reset_all();
  for (int inst = 0; inst < INSTANCES; inst++) setup_ring(inst, region_base(inst), 8);
  case (name)
    "top_regs_reset": test_regs_reset();
    "top_regs_first_cycle": test_regs_first_cycle();
    "top_job_doorbell": test_job_doorbell();
    "top_conv_int8": test_conv_int8();
    "top_job_multi_ring": test_job_multi_ring();
    "top_dual_instance": test_dual_instance();
    "top_reset_mid_traffic": test_reset_mid_traffic();
    "top_layer_depthwise": test_layer_depthwise();
    "top_random_init": test_conv_int8();
    "top_layer_matmul": test_layer_matmul();
    "top_layer_add": test_layer_add();
    "top_layer_precision": test_layer_precision();
    "top_layer_post": test_layer_post();
    "top_layer_pool": test_layer_pool();
    "top_xfer_patterns": test_xfer_patterns();
    "top_err_desc": test_err_desc();
    "top_err_load_slverr": test_err_axi(0, 2'b10);
    "top_err_load_decerr": test_err_axi(0, 2'b11);
    "top_err_store_slverr": test_err_axi(1, 2'b10);
    "top_err_store_decerr": test_err_axi(1, 2'b11);
    "top_err_abort": test_err_abort();
    "top_err_watchdog": test_err_watchdog();
    "top_err_spad_ded": test_err_spad_ded();
    "top_err_scrub_ded": test_err_scrub_ded();
    "top_err_poison": test_err_poison();
    "top_err_acc_ded": test_err_acc_ded();
    "top_ecc_correct": test_ecc_correct();
    "top_perf_conv": test_perf_conv();
    "top_perf_conv_half_zero": test_perf_conv_half_zero();
    "top_perf_conv_mode_w": test_perf_conv_mode_w();
    "top_perf_dma_read": test_perf_dma_read();
    "top_err_residue": test_err_residue();
    "top_err_watchdog_acc": test_err_watchdog_acc();
    "top_err_later": test_err_later();
    "top_modes_types_a": test_modes_types(SKIP_MODE_A);
    "top_modes_types_w": test_modes_types(SKIP_MODE_W);
    "top_modes_types_auto": test_modes_types(SKIP_MODE_AUTO);
    "top_modes_precision_a": test_modes_precision(SKIP_MODE_A);
    "top_modes_precision_w": test_modes_precision(SKIP_MODE_W);
    "top_modes_precision_auto": test_modes_precision(SKIP_MODE_AUTO);
    "top_modes_zero": test_modes_zero();
    "top_modes_switch": test_modes_switch();
    "top_modes_wgt_sparse": test_modes_wgt_sparse();
    "top_modes_matmul_w": test_modes_matmul_w();
    "top_modes_int4_sparse": test_modes_int4_sparse();
    "top_modes_int4_blocks": test_modes_int4_blocks();
    "top_modes_high_first": test_modes_high_first();
    "top_modes_high_first_spec_w": test_modes_high_first_spec_w();
    "top_modes_high_first_errors": test_modes_high_first_errors();
    "top_modes_monitor": test_modes_monitor();
    "top_modes_w_partial_group": test_modes_w_partial_group();
    "top_modes_high_first_bound": test_modes_high_first_bound();
    "top_modes_high_first_port": test_modes_high_first_port();
    "top_modes_high_first_drain": test_modes_high_first_drain();
    "top_review_high_first_w": test_review_high_first_w();
    "top_review_depthwise_stride2": test_review_depthwise_stride2();
    "top_review_scrub_busy_bank": test_review_scrub_busy_bank();
    "top_review_reset_first_access": test_review_reset_first_access();
    "top_csr_end_race": test_csr_end_race();
    "top_csr_busy_writes": test_csr_busy_writes();
    "top_csr_count_race": test_csr_count_race();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
