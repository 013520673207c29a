// HOST WRITES THAT MEET A JOB END
typedef enum int {
  RACE_DOORBELL,
  RACE_ABORT,
  RACE_CLEAR
} race_kind_e;

localparam int RACE_TRIES = 3;

// Edges from the edge that accepts a write of IRQ_ENABLE or IRQ_STATUS to the edge that samples irq
// changed. The job end sets IRQ_STATUS.DONE with STATE, so irq rises this many edges after the last cycle
// in which STATE reads BUSY, whatever the register file's own latency.
longint race_irq_lag;

task automatic race_measure_irq_lag();
  logic [1:0] resp;
  longint write_edge;
  longint fall_edge = -1;

  reg_write(0, REG_IRQ_ENABLE, 0);
  reg_write(0, REG_RING_TAIL, ring_head[0]);
  reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
  irq_rise_cycle[0] = -1;
  g_inst[0].u_host.write_at(REG_IRQ_ENABLE, IRQ_DOORBELL_IGNORED, 4'hF, cycle + 4, write_edge,
                            resp);
  repeat (6) @(posedge clk);
  if (irq_rise_cycle[0] < 0) begin
    fail("irq did not rise after IRQ_ENABLE was written over a pending DOORBELL_IGNORED");
    return;
  end
  race_irq_lag = irq_rise_cycle[0] - write_edge;
  $display("RACE irq follows a register write by %0d edges", race_irq_lag);

  // the clear lowers irq as late as the enable raised it
  fork
    g_inst[0].u_host.write_at(REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED, 4'hF, cycle + 4, write_edge,
                              resp);
    begin
      longint start = cycle;

      do @(posedge clk); while (irq[0] !== 1'b0 && cycle - start < 20);
      fall_edge = cycle;
    end
  join
  check_value("edges from an IRQ_STATUS clear to irq low", fall_edge - write_edge, race_irq_lag);
  reg_write(0, REG_IRQ_ENABLE, 0);
endtask

function automatic string race_name(race_kind_e kind);
  case (kind)
    RACE_DOORBELL: return "doorbell";
    RACE_ABORT: return "abort";
    default: return "DONE clear";
  endcase
endfunction

// JOB_CYCLES counts the cycles in which STATE reads BUSY, from the cycle after the doorbell takes effect
// to the last cycle of the job.
task automatic race_check_job_cycles(longint doorbell_edge, longint end_cycle, string what);
  longint unsigned cycles;

  read_counter64(0, REG_JOB_CYCLES_LO, cycles);
  check_value({what, ": JOB_CYCLES against the cycles STATE read BUSY"}, cycles,
              end_cycle - doorbell_edge);
endtask

// Lands one write offset cycles after the predicted last cycle of a one-layer job and checks the
// outcome against the rule for the cycle it actually landed in. A late doorbell starts a second job
// of the same layer in the next entry.
task automatic race_run(race_kind_e kind, int offset, layer_t layer, inout longint duration,
                        output int landed);
  int entry = ring_head[0];
  int tail = (entry + 1) % ring_size[0];
  int next_tail = (entry + 2) % ring_size[0];
  string what = $sformatf("%s %0d cycles from the job end", race_name(kind), offset);
  logic [11:0] addr;
  logic [31:0] data;
  logic [31:0] value;
  logic [1:0] resp;
  longint write_edge;
  longint predicted_end;
  longint end_cycle;
  longint start;
  expect_t expected = expect_model();
  outcome_t outcome;

  put_layer(0, entry, layer);
  put_layer(0, tail, layer);
  start_job(0, tail);
  predicted_end = doorbell_cycle[0] + duration;
  case (kind)
    RACE_DOORBELL: begin
      addr = REG_RING_TAIL;
      data = next_tail;
    end
    RACE_ABORT: begin
      addr = REG_ABORT;
      data = 1;
    end
    default: begin
      addr = REG_IRQ_STATUS;
      data = IRQ_DONE;
    end
  endcase
  g_inst[0].u_host.write_at(addr, data, 4'hF, predicted_end + offset, write_edge, resp);
  check_value({what, ": write response"}, resp, 2'b00);

  start = cycle;
  while (irq_rise_cycle[0] <= doorbell_cycle[0] && cycle - start < 20_000) @(posedge clk);
  if (irq_rise_cycle[0] <= doorbell_cycle[0]) begin
    fail({what, ": no interrupt"});
    landed = offset - 1000;
    return;
  end
  end_cycle = irq_rise_cycle[0] - race_irq_lag;
  reg_read(0, REG_STATUS, value);

  // An abort that took effect moves the end, so it lands against the prediction. Every other write
  // lands against the end it met.
  if (kind == RACE_ABORT && value[1:0] != STATE_DONE) landed = int'(write_edge - predicted_end);
  else begin
    landed = int'(write_edge - end_cycle);
    if (end_cycle != predicted_end) begin
      $display("RACE %s: job ended %0d cycles after the doorbell, predicted %0d", what,
               end_cycle - doorbell_cycle[0], duration);
      duration = end_cycle - doorbell_cycle[0];
    end
  end
  what = $sformatf("%s %0d cycles from the job end", race_name(kind), landed);
  $display("RACE %s: write at edge %0d, last BUSY cycle %0d, STATUS 0x%0h", what, write_edge,
           end_cycle, value);

  case (kind)
    RACE_DOORBELL: begin
      if (landed <= 0) begin
        // STATE still BUSY, so the doorbell is ignored
        wait_job(0, expected, outcome, what);
        race_check_job_cycles(doorbell_cycle[0], end_cycle, what);
        reg_expect(0, REG_RING_TAIL, tail);
        reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED, IRQ_DOORBELL_IGNORED);
        reg_expect(0, REG_STATUS, STATUS_INIT_DONE | STATE_DONE);
        reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
      end else begin
        // the first job is checked at its end, before the second stores anything
        compare_memory(0, {what, ", first job"});
        check_value({what, ": STATE"}, value[1:0], STATE_BUSY);
        reg_expect(0, REG_RING_TAIL, next_tail);
        reg_expect(0, REG_RING_HEAD, model_head[0]);
        reg_expect(0, REG_IRQ_STATUS, IRQ_DONE, IRQ_DONE | IRQ_DOORBELL_IGNORED);
        reg_write(0, REG_IRQ_STATUS, IRQ_DONE);
        while (irq[0] !== 1'b0) @(posedge clk);
        irq_rise_cycle[0] = -1;
        ring_head[0] = model_head[0];
        model_job(0, next_tail);
        doorbell_cycle[0] = write_edge;
        wait_job(0, expected, outcome, {what, ", second job"});
        race_check_job_cycles(write_edge, outcome.end_cycle - race_irq_lag, {what, ", second job"});
      end
    end
    RACE_ABORT: begin
      if (landed <= -1) begin
        // BUSY and not the last cycle, so the job is aborted
        expected = expect_error(ERR_ABORTED, 0, 1'b0);
        expected.detect_cycle = write_edge + 1;
        expected.later = 0;
        if (value[1:0] == STATE_DONE) compare_memory(0, {what, ", job that ended DONE"});
        wait_job(0, expected, outcome, what);
        if (outcome.state == STATE_FAILED)
          $display("RACE %s: ERR_ADDR 0x%0h", what, outcome.err_addr);
      end else begin
        // ignored in the last cycle and after it
        wait_job(0, expected, outcome, what);
        race_check_job_cycles(doorbell_cycle[0], end_cycle, what);
      end
    end
    default: begin
      // a clear in the cycle DONE is set leaves it set, and a clear after it clears it
      expected.irq_cleared = landed >= 1;
      wait_job(0, expected, outcome, what);
      race_check_job_cycles(doorbell_cycle[0], end_cycle, what);
    end
  endcase
endtask

task automatic test_csr_end_race();
  layer_t layer = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  race_kind_e kinds[8] = '{
      RACE_DOORBELL,
      RACE_DOORBELL,
      RACE_ABORT,
      RACE_ABORT,
      RACE_ABORT,
      RACE_ABORT,
      RACE_CLEAR,
      RACE_CLEAR
  };
  int offsets[8] = '{0, 1, -3, -2, -1, 0, 0, 1};
  longint duration = 0;
  outcome_t outcome;

  // The scrubber is off and the memory answers after a fixed latency, so a job repeats to the cycle.
  reg_write(0, REG_SCRUB_CONTROL, 0);
  port(0).fixed_mode(40);
  race_measure_irq_lag();
  place_layer(0, layer, place_default());

  // two plain runs give the job's length, and must agree
  for (int run = 0; run < 2; run++) begin
    longint seen;

    run_layer(0, layer, $sformatf("race job %0d without a race", run), outcome);
    seen = outcome.end_cycle - race_irq_lag - outcome.doorbell_cycle;
    race_check_job_cycles(outcome.doorbell_cycle, outcome.end_cycle - race_irq_lag, $sformatf(
                          "race job %0d without a race", run));
    if (run == 1 && seen != duration)
      $display("RACE job length %0d cycles in the second run, %0d in the first", seen, duration);
    duration = seen;
  end
  $display("RACE job length %0d cycles from the doorbell to the last BUSY cycle", duration);

  foreach (kinds[i]) begin
    int landed;
    int tries = 0;

    do begin
      race_run(kinds[i], offsets[i], layer, duration, landed);
      tries++;
    end while (landed != offsets[i] && tries < RACE_TRIES);
    if (landed != offsets[i])
      fail($sformatf(
           "%s: no write landed %0d cycles from the job end in %0d tries",
           race_name(
               kinds[i]
           ),
           offsets[i],
           RACE_TRIES
           ));
  end
  reg_write(0, REG_SCRUB_CONTROL, 1);
endtask

// RING REGISTERS WRITTEN UNDER A RUNNING RING
localparam int BUSY_OLD_SIZE = 8;
localparam int BUSY_NEW_SIZE = 12;

// A descriptor that fails validation, placed wherever a job that took the new base or size would read.
function automatic desc_t busy_invalid_descriptor();
  desc_t words = layout::desc_pack(layout::conv_layer(4, 4, 16, 16, 1, 1, 0));

  words[13] = 32'h1;
  return words;
endfunction

function automatic bit busy_fetched(longint unsigned addr);
  port_state st = port(0);

  foreach (st.ar_log[i]) if (st.ar_log[i] == addr[39:0]) return 1'b1;
  return 1'b0;
endfunction

task automatic busy_ring_writes();
  longint unsigned old_base = region_base(0);
  longint unsigned new_base = region_base(0) + 40'h8000;
  desc_t invalid = busy_invalid_descriptor();
  place_t place = place_default();
  port_state st = port(0);
  layer_t layer;
  outcome_t outcome;

  setup_ring(0, old_base, BUSY_OLD_SIZE);
  for (int entry = 0; entry < BUSY_NEW_SIZE; entry++) begin
    memory::init_words(new_base + 256 * entry, invalid);
    if (entry >= BUSY_OLD_SIZE) memory::init_words(old_base + 256 * entry, invalid);
  end

  // two jobs move the head to 2
  for (int k = 0; k < 2; k++) begin
    layer = layout::conv_layer(4, 4, 16, 16, 1, 1, 0);
    place_layer(0, layer, place);
    run_layer(0, layer, $sformatf("ring job %0d before the busy writes", k), outcome);
  end

  // Seven layers from entry 2 wrap to entry 0. The fetch of entry 2 is held, so entries 7 and 0 are fetched
  // after the ring registers change.
  for (int k = 0; k < 7; k++) begin
    layer = layout::conv_layer(4, 4, 16, 16, 1, 1, 0);
    layer.fence_load_compute = k > 0;
    layer.fence_load_store = k > 0;
    layer.fence_compute_store = k > 0;
    place_layer(0, layer, place);
    layer.last = k == 6;
    put_layer(0, (2 + k) % BUSY_OLD_SIZE, layer);
  end
  st.hold_low = entry_addr(0, 2);
  st.hold_high = entry_addr(0, 2) + 255;
  st.hold = 1'b1;
  start_job(0, 1);
  repeat (100) @(posedge clk);
  reg_write(0, REG_RING_BASE_LO, new_base[31:0]);
  reg_write(0, REG_RING_BASE_HI, {24'd0, new_base[39:32]});
  reg_write(0, REG_RING_SIZE, BUSY_NEW_SIZE);
  reg_write(0, REG_RING_HEAD, 5);
  reg_write(0, REG_RING_TAIL, 9);
  reg_expect(0, REG_STATUS, STATUS_INIT_DONE | STATE_BUSY);
  reg_expect(0, REG_RING_BASE_LO, new_base[31:0]);
  reg_expect(0, REG_RING_SIZE, BUSY_NEW_SIZE);
  reg_expect(0, REG_RING_HEAD, 2);
  reg_expect(0, REG_RING_TAIL, 1);
  reg_expect(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED, IRQ_DOORBELL_IGNORED);
  if (!busy_fetched(entry_addr(0, 2)))
    fail("ring entry 2 not fetched before the ring registers were written");
  if (busy_fetched(entry_addr(0, 7)) || busy_fetched(entry_addr(0, 0)))
    fail("ring entries 7 and 0 fetched while entry 2 was held, more than four ahead");
  st.hold = 1'b0;
  wait_job(0, expect_model(), outcome, "seven layers with the ring registers written");
  for (int entry = 0; entry < BUSY_NEW_SIZE; entry++) begin
    if (busy_fetched(new_base + 256 * entry))
      fail($sformatf("entry %0d fetched from the new ring base during the running job", entry));
    if (entry >= BUSY_OLD_SIZE && busy_fetched(old_base + 256 * entry))
      fail($sformatf("entry %0d fetched past the running job's RING_SIZE", entry));
  end
  reg_expect(0, REG_RING_TAIL, 1);
  reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);

  // The next doorbell takes the new base and size as they were written. Its tail of 9 is valid only
  // below the new size, and the old base holds an invalid entry 1.
  memory::init_words(old_base + 256, invalid);
  setup_ring(0, new_base, BUSY_NEW_SIZE);
  layer = layout::conv_layer(4, 4, 16, 16, 3, 1, 1);
  place_layer(0, layer, place);
  put_layer(0, 1, layer);
  ring_doorbell(0, 9);
  wait_job(0, expect_model(), outcome, "next job on the ring written while busy");
  reg_write(0, REG_IRQ_STATUS, IRQ_DOORBELL_IGNORED);
endtask

// WATCHDOG WRITTEN WHILE IT COUNTS
// The activation load is held from the doorbell, WATCHDOG is written write_offset cycles after it, and the
// load goes on release_offset cycles after it. A negative release_offset releases it after the write.
task automatic busy_watchdog_case(string what, layer_t layer, int limit_before, int write_offset,
                                  int limit_after, int release_offset, int expected_code);
  port_state st = port(0);
  expect_t expected = expect_model();
  outcome_t outcome;
  longint write_edge;

  reg_write(0, REG_WATCHDOG, limit_before);
  st.hold_low = layer.xfer[0].ext_addr & ~longint'(31);
  st.hold_high = layer.xfer[0].ext_addr + 16 * act_words(layer);
  st.hold = 1'b1;
  put_layer(0, ring_head[0], layer);
  if (expected_code != 0) expected = expect_error(expected_code, entry_addr(0, ring_head[0]));
  start_job(0, (ring_head[0] + 1) % ring_size[0]);
  while (cycle < doorbell_cycle[0] + write_offset) @(posedge clk);
  reg_write(0, REG_WATCHDOG, limit_after);
  write_edge = last_write_cycle(0);
  if (release_offset >= 0) while (cycle < doorbell_cycle[0] + release_offset) @(posedge clk);
  st.hold = 1'b0;

  // expiry at the later of the write and the new limit
  if (expected_code != 0)
    expected.detect_cycle = write_edge + 1 > doorbell_cycle[0] + limit_after ?
        write_edge + 1 : doorbell_cycle[0] + limit_after;
  wait_job(0, expected, outcome, what);
  if (expected_code != 0 && outcome.end_cycle < doorbell_cycle[0] + limit_after)
    fail($sformatf(
         "%s: failure %0d cycles after the doorbell, limit %0d",
         what,
         outcome.end_cycle - doorbell_cycle[0],
         limit_after
         ));
  if (expected_code == 0 && outcome.end_cycle < doorbell_cycle[0] + release_offset)
    fail($sformatf("%s: job ended while its load was held", what));
endtask

task automatic busy_watchdog_writes();
  layer_t layer = layout::conv_layer(8, 8, 16, 16, 3, 1, 1);

  place_layer(0, layer, place_default());
  busy_watchdog_case("watchdog turned off before it expires", layer, 600, 300, 0, 1200, 0);
  busy_watchdog_case("watchdog raised before it expires", layer, 600, 300, 100_000, 1200, 0);
  busy_watchdog_case("watchdog set below the cycles already run", layer, 0, 1000, 400, -1,
                     ERR_WATCHDOG);
  busy_watchdog_case("watchdog lowered ahead of the cycles run", layer, 100_000, 200, 700, 700,
                     ERR_WATCHDOG);
  reg_write(0, REG_WATCHDOG, 0);
  clean_job(0, "clean job after the watchdog writes");
endtask

task automatic test_csr_busy_writes();
  port(0).fixed_mode(40);
  busy_ring_writes();
  setup_ring(0, region_base(0) + 40'h4000, BUSY_OLD_SIZE);
  busy_watchdog_writes();
endtask

// READ-CLEAR COUNTER CLEARED WHILE IT COUNTS
// Every operand word of a layer holds a single-bit error, so SPAD_CE_COUNT counts client reads while the
// layer computes. Each clear is paired with a read accepted in the cycle the clear takes effect, which
// returns the count just before it. Because the clear keeps the increment of its own cycle, the reads
// and the final value add up to the count of a run without clears. Two runs without clears show that the
// count repeats.
task automatic test_csr_count_race();
  layer_t layer = layout::conv_layer(8, 8, 32, 32, 3, 1, 1);
  logic [127:0] clean[int];
  longint unsigned totals[3];
  int clears = 0;
  int counted = 0;  // clears whose paired read found increments since the last clear
  outcome_t outcome;

  reg_write(0, REG_SCRUB_CONTROL, 0);
  port(0).fixed_mode(40);
  place_layer(0, layer, place_default());
  run_layer(0, layer, "load before the single-bit errors", outcome);
  for (int slot = 0; slot < 3; slot++) layer.xfer[slot] = '0;
  for (int w = layer.act_base / 16; w < layer.act_base / 16 + act_words(layer); w++)
    spad_backdoor_read(0, w, clean[w]);
  for (int w = layer.wgt_base / 16; w < layer.wgt_base / 16 + wgt_words(layer); w++)
    spad_backdoor_read(0, w, clean[w]);

  for (int run = 0; run < 3; run++) begin
    string what = run == 1 ? "single-bit errors with counter clears" : $sformatf(
        "single-bit errors, run %0d without clears", run
    );
    logic [31:0] value;

    foreach (clean[w]) begin
      spad_backdoor_write(0, w, clean[w]);
      spad_backdoor_flip(0, w, w % 137);
    end
    reg_write(0, REG_SPAD_CE_COUNT, 0);
    reg_expect(0, REG_SPAD_CE_COUNT, 0);
    totals[run] = 0;
    layer.last  = 1'b1;
    put_layer(0, ring_head[0], layer);
    start_job(0, (ring_head[0] + 1) % ring_size[0]);
    while (run == 1 && irq_rise_cycle[0] <= doorbell_cycle[0]) begin
      longint write_edge;
      longint read_edge;
      logic [1:0] write_resp;
      logic [1:0] read_resp;

      repeat ($urandom_range(6)) @(posedge clk);
      g_inst[0].u_host.write_with_read(REG_SPAD_CE_COUNT, $urandom, 4'($urandom), REG_SPAD_CE_COUNT,
                                       write_edge, read_edge, value, write_resp, read_resp);
      check_value("counter clear response", write_resp, 2'b00);
      check_value("counter read response", read_resp, 2'b00);
      if (read_edge != write_edge + 1)
        fail($sformatf(
             "counter read accepted %0d edges after the clear, not in the cycle it takes effect",
             read_edge - write_edge
             ));
      totals[run] += value;
      clears++;
      counted += value != 0;
    end
    wait_job(0, expect_model(), outcome, what);
    reg_read(0, REG_SPAD_CE_COUNT, value);
    totals[run] += value;
    $display("COUNT %s: %0d corrected reads in %0d job cycles", what, totals[run],
             outcome.job_cycles);
  end
  $display("COUNT %0d clears, %0d of them after increments since the previous one", clears,
           counted);
  if (totals[0] == 0) fail("no single-bit error was counted");
  check_value("corrected reads of two runs without clears", totals[2], totals[0]);
  check_value("corrected reads kept across the clears", totals[1], totals[0]);

  foreach (clean[w]) spad_backdoor_write(0, w, clean[w]);
  reg_write(0, REG_SPAD_CE_COUNT, 0);
  reg_write(0, REG_SCRUB_CONTROL, 1);
endtask
