// PE array testbench with sums computed here from the elements.
module tb_pe_array;
  import jnp_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int FLUSH_IDLE_CYCLES = 4;  // the PEs clear a cycle late, and idle is registered twice
  localparam int OUTPUTS = LANES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  jnp_ctl_if ctl_if ();
  jnp_ring_if ring_if ();
  jnp_drain_if drain_if ();
  jnp_spec_if spec_if ();

  jnp_pe_array u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_if.pe),
      .ring (ring_if.pe),
      .drain(drain_if.pe),
      .spec (spec_if.pe)
  );

  logic [NUM_PE-1:0] skipping;
  logic [NUM_PE-1:0] lower_open;  // the PE is in the lower passes of its oldest undecided group
  logic [NUM_PE-1:0] copy_waiting;
  logic [NUM_PE-1:0] copy_waiting_q;

  for (genvar p = 0; p < NUM_PE; p++) begin : g_skip
    assign skipping[p]     = u_dut.g_pe[p].u_pe.skip;
    assign lower_open[p]   = !u_dut.g_pe[p].u_pe.top_pass && u_dut.g_pe[p].u_pe.undecided == 2'd1;
    assign copy_waiting[p] = u_dut.g_pe[p].u_pe.snap_wait;
  end

  // SCENARIO
  string scenario;
  string test_name;
  int drain_ready_pct;
  int row_pct;
  int drop_pct;
  int errors = 0;
  int cycle = 0;

  // STREAMS
  // Every row and word carries the lower round it belongs to (-1 outside lower passes) and whether
  // it is one of the closing words that a cut tile still sends.
  ring_row_t rows[$];
  int row_tile[$];
  bit row_closing[$];
  queue_word_t words[NUM_PE][$];
  int word_tile[NUM_PE][$];
  bit word_closing[NUM_PE][$];
  int row_sent;
  int word_sent[NUM_PE];
  int credits[NUM_PE];

  // EXPECTED RESULTS, one entry per tile
  int tile_outputs[$];
  longint tile_exact[$];  // (tile * NUM_PE + pe) * OUTPUTS + output
  bit tile_fault[$];  // tile * NUM_PE + pe
  bit tile_top[$];  // the tile is the top-pass round of a high-first group
  int tile_top_round[$];  // top-pass round of a lower round, or -1
  bit tile_drop[$];  // tile * NUM_PE + pe, the group stops at the decision
  int tiles_checked;
  int beats_seen;
  bit pe_seen[NUM_PE];
  bit upper_due[NUM_PE];
  int position_count[LANES];
  int single_position;
  int two_rows;
  longint cycle_bound;  // pops at one a cycle and rows at two a cycle, slowest PE per tile

  // SPECULATION
  typedef enum int {
    PHASE_DURING,  // decision at a random delay after the top round
    PHASE_BEFORE,  // lower passes held back until the decision
    PHASE_AFTER    // decision once every lower word has been sent and taken
  } phase_e;

  int decision_at;  // cycle the pending decision is driven, or -1
  int decision_tile;  // lower round of the pending decision, or -1
  logic [NUM_PE-1:0] decision_drop;
  bit decision_all;  // tile_dropped
  int all_drop_pct;
  bit truncate;
  bit phases;
  phase_e tile_phase[int];
  bit tile_decided[int];
  int rows_left[int];  // lower rows and words of a round not yet sent
  int words_left[int];
  int settle_at;  // cycle an after-phase decision may go once everything has been sent
  int cut_tile;
  int row_cut_at;
  int word_cut_at;
  int decisions;
  int all_decisions;
  int groups_dropped;
  int skip_cycles;
  int rows_cut;
  int words_cut;
  int phase_count[3];
  int decided_open;  // groups still in their lower passes when the decision came
  int decided_closed;

  // LOWER-PASS TERMS
  // Each nonzero lower-pass slice of a high-first group adds the terms of one entry, in the order
  // the PE pops them. A dropped group drains its top-pass sums plus a prefix of these terms.
  longint lower_weight[$];  // (weight_first[tile] + entry) * OUTPUTS + output
  int weight_first[int];
  longint term_scale[$];  // digit times the weight of its position
  int term_entry[$];
  int term_first[$];  // tile * NUM_PE + pe
  int term_count[$];
  bit prefix_fit[NUM_PE][$];  // prefix lengths that match the beats drained so far
  int prefix_none;  // dropped groups that drained their top-pass sums alone
  int prefix_part;
  int prefix_whole;

  // COPY WAIT
  int copy_waits;  // top passes that ended with the other bank still held
  int copy_wait_cycles;

  // ELEMENT ARITHMETIC
  function automatic int slices_of(input int prec);
    return prec == 0 ? 1 : prec == 1 ? 2 : 4;
  endfunction

  function automatic longint wrap_bits(input longint value, input int bits);
    longint masked;
    masked = value & ((64'sd1 <<< bits) - 1);
    if (masked[bits-1]) masked = masked - (64'sd1 <<< bits);
    return masked;
  endfunction

  function automatic int mod3(input longint value);
    longint r;
    r = value % 3;
    if (r < 0) r = r + 3;
    return int'(r);
  endfunction

  // Digit i is nibble i read as a signed number plus the top bit of nibble i-1.
  function automatic void recode(input longint value, input int k, output int digit[4]);
    for (int i = 0; i < 4; i++) begin
      int nibble;
      int carry;
      digit[i] = 0;
      if (i < k) begin
        nibble = int'((value >>> (4 * i)) & 15);
        if (nibble >= 8) nibble = nibble - 16;
        carry = i == 0 ? 0 : int'((value >>> (4 * i - 1)) & 1);
        digit[i] = nibble + carry;
      end
    end
  endfunction

  // style 0 zero, 1 dense, 2 sparse digits, 3 extreme, 4 small
  function automatic longint make_elem(input int prec, input int style);
    int     k;
    longint value;
    k = slices_of(prec);
    case (style)
      0: value = 0;
      1: value = longint'($urandom) ^ (longint'($urandom) << 32);
      2: begin
        value = 0;
        for (int i = 0; i < k; i++) begin
          if ($urandom_range(1, 0) == 1) value += longint'($urandom_range(15, 0) - 8) << (4 * i);
        end
      end
      3:
      value = $urandom_range(1, 0) == 1 ? -(64'sd1 <<< (4 * k - 1)) : (64'sd1 <<< (4 * k - 1)) - 1;
      default: value = longint'($urandom_range(6, 0)) - 3;
    endcase
    return wrap_bits(value, 4 * k);
  endfunction

  function automatic ring_row_t make_row(input longint weight[OUTPUTS], input int prec,
                                         input bit last);
    ring_row_t row;
    int        k;
    int        digit[4];
    k   = slices_of(prec);
    row = '0;
    for (int g = 0; g < LANES / k; g++) begin
      recode(weight[g], k, digit);
      for (int i = 0; i < k; i++) row.slices[g*k+i] = slice_t'(digit[i]);
      row.elem_res[g] = 2'(mod3(weight[g]));
    end
    row.group_last = last;
    row.pass_last  = last;
    return row;
  endfunction

  function automatic queue_word_t make_word(input longint elem[OUTPUTS], input int queue_prec,
                                            input int row_prec, input bit diagonal, input bit last);
    queue_word_t word;
    int          k;
    int          digit[4];
    k = slices_of(queue_prec);
    word = '0;
    for (int e = 0; e < LANES / k; e++) begin
      recode(elem[e], k, digit);
      for (int i = 0; i < k; i++) begin
        word.slices[e*k+i]    = slice_t'(digit[i]);
        word.zero_map[e*k+i]  = digit[i] == 0;
        word.slice_res[e*k+i] = 2'(mod3(digit[i]));
      end
    end
    word.rows            = diagonal ? 6'd1 : 6'(LANES / k);
    word.mode.row_prec   = prec_e'(row_prec);
    word.mode.queue_prec = prec_e'(queue_prec);
    word.mode.diagonal   = diagonal;
    word.group_last      = last;
    return word;
  endfunction

  // TILE GENERATION
  // A tile is one group per PE. Inactive PEs get zero words, as the distribution network sends
  // them.
  task automatic add_tile(input int row_prec, input int queue_prec, input bit diagonal,
                          input int word_count, input int style_max, input bit inject_fault);
    /*verilator no_inline_task*/
    int     kr;
    int     kq;
    int     outputs;
    int     elems;
    int     base;
    int     fault_pe;
    longint weight   []        [OUTPUTS];
    longint elem     [OUTPUTS];
    bit     active   [NUM_PE ];
    int     slowest;
    kr = slices_of(row_prec);
    kq = slices_of(queue_prec);
    outputs = LANES / kr;
    elems = diagonal ? 1 : LANES / kq;
    base = tile_outputs.size() * NUM_PE;
    tile_outputs.push_back(outputs);
    tile_top.push_back(1'b0);
    tile_top_round.push_back(-1);
    for (int i = 0; i < NUM_PE * OUTPUTS; i++) tile_exact.push_back(0);
    for (int p = 0; p < NUM_PE; p++) begin
      tile_fault.push_back(1'b0);
      tile_drop.push_back(1'b0);
      term_first.push_back(term_scale.size());
      term_count.push_back(0);
    end
    for (int p = 0; p < NUM_PE; p++) active[p] = $urandom_range(9, 0) != 0;
    fault_pe = inject_fault ? int'($urandom_range(NUM_PE - 1, 0)) : -1;
    if (fault_pe >= 0) active[fault_pe] = 1'b1;

    // rows
    weight = new[word_count * elems];
    for (int r = 0; r < word_count * elems; r++) begin
      int style;
      style = $urandom_range(style_max, 1);
      for (int g = 0; g < OUTPUTS; g++) weight[r][g] = g < outputs ? make_elem(row_prec, style) : 0;
      push_row(make_row(weight[r], row_prec, r == word_count * elems - 1), -1, 1'b0);
    end

    // queue words
    slowest = 0;
    for (int p = 0; p < NUM_PE; p++) begin
      int pe_cycles;
      pe_cycles = 0;
      for (int w = 0; w < word_count; w++) begin
        queue_word_t word;
        int          style;
        // styles past style_max give one nonzero slice, then an all-zero word
        style = active[p] ? int'($urandom_range(style_max + 2, 0)) : 0;
        for (int e = 0; e < OUTPUTS; e++) elem[e] = 0;
        if (style == style_max + 1 && !diagonal) begin
          int position;
          int digit;
          position = single_position;
          single_position = (single_position + 1) % LANES;
          digit = int'($urandom_range(13, 0)) - 7;
          if (digit >= 0) digit++;
          elem[position/kq] = longint'(digit) <<< (4 * (position % kq));
          position_count[position]++;
        end else if (style <= style_max) begin
          for (int e = 0; e < (diagonal ? LANES / kq : elems); e++) begin
            elem[e] = make_elem(queue_prec, style);
          end
        end
        word = make_word(elem, queue_prec, row_prec, diagonal, w == word_count - 1);
        if (p == fault_pe && w == 0) begin
          int victim;
          victim = -1;
          for (int s = 0; s < LANES; s++) if (word.zero_map[s] && victim < 0) victim = s;
          if (victim < 0) begin
            victim = LANES - 1;
            elem[(LANES-1)/kq] = 0;
            for (int i = 0; i < kq; i++) begin
              word.slices[LANES-kq+i]    = '0;
              word.zero_map[LANES-kq+i]  = 1'b1;
              word.slice_res[LANES-kq+i] = '0;
            end
          end
          word.slice_res[victim] = 2'(1 + $urandom_range(1, 0));
          tile_fault[base+p] = 1'b1;
        end
        push_word(p, word, -1, 1'b0);
        pe_cycles += word_cycles(word);

        // sums
        if (diagonal) begin
          for (int c = 0; c < outputs; c++) begin
            tile_exact[(base+p)*OUTPUTS+c] += elem[c] * weight[w][c];
          end
        end else begin
          for (int e = 0; e < elems; e++) begin
            for (int g = 0; g < outputs; g++) begin
              tile_exact[(base+p)*OUTPUTS+g] += elem[e] * weight[w*elems+e][g];
            end
          end
        end
      end
      if (pe_cycles > slowest) slowest = pe_cycles;
    end
    cycle_bound += slowest;
  endtask

  // High-first group: the reduction of entries is passed once per slice position of the streamed
  // operand, highest first. The top pass drains as a round of its own, and the next round holds the
  // whole sums.
  task automatic add_tile_hf(input int row_prec, input int queue_prec, input int entries,
                             input int style_max);
    /*verilator no_inline_task*/
    int     kr;
    int     kq;
    int     outputs;
    int     top_base;
    int     rest_base;
    int     lower;
    int     closing_rows;
    longint weight       []       [OUTPUTS];
    longint elem         [];
    bit     active       [NUM_PE];
    int     slowest;
    kr = slices_of(row_prec);
    kq = slices_of(queue_prec);
    outputs = LANES / kr;
    top_base = tile_outputs.size() * NUM_PE;
    tile_outputs.push_back(outputs);
    tile_top.push_back(kq > 1);
    tile_top_round.push_back(-1);
    for (int i = 0; i < NUM_PE * OUTPUTS; i++) tile_exact.push_back(0);
    for (int p = 0; p < NUM_PE; p++) begin
      tile_fault.push_back(1'b0);
      tile_drop.push_back(1'b0);
      term_first.push_back(term_scale.size());
      term_count.push_back(0);
    end
    rest_base = top_base;
    if (kq > 1) begin
      rest_base = tile_outputs.size() * NUM_PE;
      tile_outputs.push_back(outputs);
      tile_top.push_back(1'b0);
      tile_top_round.push_back(top_base / NUM_PE);
      for (int i = 0; i < NUM_PE * OUTPUTS; i++) tile_exact.push_back(0);
      for (int p = 0; p < NUM_PE; p++) begin
        tile_fault.push_back(1'b0);
        tile_drop.push_back(1'b0);
        term_first.push_back(0);
        term_count.push_back(0);
      end
    end
    for (int p = 0; p < NUM_PE; p++) active[p] = $urandom_range(9, 0) != 0;
    lower = kq > 1 ? rest_base / NUM_PE : -1;
    if (lower >= 0) begin
      tile_phase[lower]   = phases ? phase_e'($urandom_range(2, 0)) : PHASE_DURING;
      tile_decided[lower] = 1'b0;
      rows_left[lower]    = 0;
      words_left[lower]   = 0;
    end

    // rows, sent again for every pass
    // A cut tile still sends the last rows of pass 0, as many as a closing broadcast word holds.
    closing_rows = $urandom_range(entries < LANES ? entries : LANES, 1);
    weight = new[entries];
    if (lower >= 0) weight_first[lower] = lower_weight.size() / OUTPUTS;
    for (int e = 0; e < entries; e++) begin
      int style;
      style = $urandom_range(style_max, 1);
      for (int g = 0; g < OUTPUTS; g++) weight[e][g] = g < outputs ? make_elem(row_prec, style) : 0;
      if (lower >= 0) for (int g = 0; g < OUTPUTS; g++) lower_weight.push_back(weight[e][g]);
    end
    for (int q = kq - 1; q >= 0; q--) begin
      for (int e = 0; e < entries; e++) begin
        ring_row_t row;
        row = make_row(weight[e], row_prec, 1'b0);
        row.pass_last = e == entries - 1;
        row.group_last = q == 0 && e == entries - 1;
        push_row(row, q == kq - 1 ? -1 : lower, q == 0 && e >= entries - closing_rows);
      end
    end

    // queue words, 32 entries of one position each
    slowest = 0;
    elem = new[entries];
    for (int p = 0; p < NUM_PE; p++) begin
      int pe_cycles;
      pe_cycles = 0;
      for (int e = 0; e < entries; e++) begin
        elem[e] = active[p] ?
            make_elem(queue_prec, $urandom_range(style_max + 1, 1) % (style_max + 1)) : 0;
      end
      if (lower >= 0) term_first[rest_base+p] = term_scale.size();
      for (int q = kq - 1; q >= 0; q--) begin
        for (int first = 0; first < entries; first += LANES) begin
          queue_word_t word;
          word = '0;
          for (int i = 0; i < LANES && first + i < entries; i++) begin
            int digit[4];
            recode(elem[first+i], kq, digit);
            word.slices[i]    = slice_t'(digit[q]);
            word.zero_map[i]  = digit[q] == 0;
            word.slice_res[i] = 2'(mod3(digit[q]));
            for (int g = 0; g < outputs; g++) begin
              longint part;
              part = longint'(digit[q]) * (64'sd1 <<< (4 * q)) * weight[first+i][g];
              if (q == kq - 1) tile_exact[(top_base+p)*OUTPUTS+g] += part;
              if (kq > 1) tile_exact[(rest_base+p)*OUTPUTS+g] += part;
            end
            if (q < kq - 1 && digit[q] != 0) begin
              term_scale.push_back(longint'(digit[q]) * (64'sd1 <<< (4 * q)));
              term_entry.push_back(first + i);
              term_count[rest_base+p]++;
            end
          end
          word.rows            = 6'(entries - first < LANES ? entries - first : LANES);
          word.position        = 2'(q);
          word.mode.row_prec   = prec_e'(row_prec);
          word.mode.queue_prec = prec_e'(queue_prec);
          word.mode.high_first = 1'b1;
          word.group_last      = q == 0 && first + LANES >= entries;
          push_word(p, word, q == kq - 1 ? -1 : lower, word.group_last);
          pe_cycles += word_cycles(word);
        end
      end
      if (pe_cycles > slowest) slowest = pe_cycles;
    end
    cycle_bound += slowest;
  endtask

  function automatic void push_row(input ring_row_t row, input int tile, input bit closing);
    rows.push_back(row);
    row_tile.push_back(tile);
    row_closing.push_back(closing);
    if (tile >= 0) rows_left[tile]++;
  endfunction

  function automatic void push_word(input int p, input queue_word_t word, input int tile,
                                    input bit closing);
    words[p].push_back(word);
    word_tile[p].push_back(tile);
    word_closing[p].push_back(closing);
    if (tile >= 0) words_left[tile]++;
  endfunction

  // A lower-pass entry of an undecided before-phase round waits for the decision.
  function automatic bit held(input int tile);
    return tile >= 0 && tile_phase[tile] == PHASE_BEFORE && !tile_decided[tile];
  endfunction

  function automatic int word_cycles(input queue_word_t word);
    int pops;
    int steps;
    pops  = 0;
    steps = 0;
    for (int s = 0; s < LANES; s++) if (!word.zero_map[s]) pops++;
    for (int i = 0; i < slices_of(int'(word.mode.queue_prec)); i++) begin
      for (int c = 0; c < LANES / slices_of(int'(word.mode.queue_prec)); c++) begin
        if (!word.zero_map[c*slices_of(int'(word.mode.queue_prec))+i]) begin
          steps++;
          break;
        end
      end
    end
    if (word.mode.diagonal) return steps > 0 ? steps : 1;
    return pops > (int'(word.rows) + 1) / 2 ? pops : (int'(word.rows) + 1) / 2;
  endfunction

  // DRIVERS
  task automatic drive_cycle(input bit feed);
    /*verilator no_inline_task*/
    ring_if.row_valid    = '0;
    ring_if.q_valid      = '0;
    ring_if.q_pe         = '0;
    ring_if.row          = '0;
    ring_if.q_word       = '0;
    drain_if.ready       = $urandom_range(99, 0) < drain_ready_pct;
    spec_if.drop_valid   = 1'b0;
    spec_if.drop         = '0;
    spec_if.tile_dropped = 1'b0;
    if (!feed) return;
    if (decision_tile >= 0 && tile_phase[decision_tile] == PHASE_AFTER && decision_at < 0 &&
        rows_left[decision_tile] == 0 && words_left[decision_tile] == 0) begin
      if (settle_at < 0) settle_at = cycle + 100 + int'($urandom_range(200, 0));
      else if (cycle >= settle_at) decision_at = cycle;
    end
    if (decision_tile >= 0 && cycle == decision_at) begin
      spec_if.drop_valid          = 1'b1;
      spec_if.drop                = decision_drop;
      spec_if.tile_dropped        = decision_all;
      tile_decided[decision_tile] = 1'b1;
      phase_count[tile_phase[decision_tile]]++;
      decided_open += $countones(lower_open);
      decided_closed += NUM_PE - $countones(lower_open);
      if (decision_all && truncate) begin
        cut_tile    = decision_tile;
        row_cut_at  = cycle + int'($urandom_range(40, 0));
        word_cut_at = cycle + int'($urandom_range(40, 0));
      end
      decision_at   = -1;
      decision_tile = -1;
      settle_at     = -1;
    end
    cut_streams();
    if (ring_if.ring_ok && $urandom_range(99, 0) < row_pct) begin
      int count;
      count = two_rows ? 2 : $urandom_range(2, 1);
      for (int r = 0; r < count; r++) begin
        if (row_sent < rows.size() && !held(row_tile[row_sent])) begin
          ring_if.row_valid[r] = 1'b1;
          ring_if.row[r]       = rows[row_sent];
          if (row_tile[row_sent] >= 0) rows_left[row_tile[row_sent]]--;
          row_sent++;
        end else break;
      end
    end
    // The word of PE p goes only on lane p mod 8, one PE of the lane's column a cycle.
    for (int lane = 0; lane < QUEUE_LANES; lane++) begin
      int start;
      start = $urandom_range(NUM_PE / QUEUE_LANES - 1, 0);
      for (int i = 0; i < NUM_PE / QUEUE_LANES; i++) begin
        int p;
        bit ready;
        p = (start + i) % (NUM_PE / QUEUE_LANES) * QUEUE_LANES + lane;
        ready = credits[p] > 0 && word_sent[p] < words[p].size();
        if (ready) ready = !held(word_tile[p][word_sent[p]]);
        if (ready && $urandom_range(3, 0) != 0) begin
          ring_if.q_valid[lane] = 1'b1;
          ring_if.q_pe[lane]    = PE_IDX_W'(p);
          ring_if.q_word[lane]  = words[p][word_sent[p]];
          if (word_tile[p][word_sent[p]] >= 0) words_left[word_tile[p][word_sent[p]]]--;
          word_sent[p]++;
          credits[p]--;
          break;
        end
      end
    end
  endtask

  // EARLY END
  // After an all-dropped decision the sequencer stops the lower passes of the tile where it
  // stands and sends only the closing words. Rows and queue words are cut at separate points.
  function automatic void cut_streams();
    if (cut_tile < 0) return;
    if (cycle == row_cut_at) begin
      for (int i = rows.size() - 1; i >= row_sent; i--) begin
        if (row_tile[i] == cut_tile && !row_closing[i]) begin
          rows.delete(i);
          row_tile.delete(i);
          row_closing.delete(i);
          rows_left[cut_tile]--;
          rows_cut++;
        end
      end
    end
    if (cycle == word_cut_at) begin
      for (int p = 0; p < NUM_PE; p++) begin
        for (int i = words[p].size() - 1; i >= word_sent[p]; i--) begin
          if (word_tile[p][i] == cut_tile && !word_closing[p][i]) begin
            words[p].delete(i);
            word_tile[p].delete(i);
            word_closing[p].delete(i);
            words_left[cut_tile]--;
            words_cut++;
          end
        end
      end
    end
    if (cycle >= row_cut_at && cycle >= word_cut_at) cut_tile = -1;
  endfunction

  // DRAIN CHECK
  task automatic check_beat(input drain_beat_t beat);
    /*verilator no_inline_task*/
    int p;
    int outputs;
    int base;
    bit dropped;
    int wrap_sum;
    int lane_sum;
    p = int'(beat.pe);
    if (tiles_checked >= tile_outputs.size()) begin
      $error("beat after the last tile: pe %0d", p);
      errors++;
      return;
    end
    outputs = tile_outputs[tiles_checked];
    base = (tiles_checked * NUM_PE + p) * OUTPUTS;
    dropped = tile_drop[tiles_checked*NUM_PE+p];
    if (pe_seen[p]) begin
      $error("tile %0d: pe %0d drained twice", tiles_checked, p);
      errors++;
    end
    if (beat.top_pass != tile_top[tiles_checked]) begin
      $error("tile %0d: pe %0d top_pass %0b, expected %0b", tiles_checked, p, beat.top_pass,
             tile_top[tiles_checked]);
      errors++;
    end
    if (beat.upper != upper_due[p]) begin
      $error("tile %0d: pe %0d upper %0b, expected %0b", tiles_checked, p, beat.upper,
             upper_due[p]);
      errors++;
    end
    if (dropped) check_prefix(beat);
    for (int j = 0; j < DRAIN_LANES && !dropped; j++) begin
      int     g;
      longint expect_value;
      g = int'(beat.upper) * DRAIN_LANES + j;
      expect_value = g < outputs ? wrap_bits(tile_exact[base+g], ACC_W) : 0;
      if ($signed(beat.values[j]) != expect_value) begin
        $error("tile %0d pe %0d output %0d: got %0d, expected %0d", tiles_checked, p, g,
               $signed(beat.values[j]), expect_value);
        errors++;
      end
    end
    if (beat.pe_last != (outputs <= DRAIN_LANES || beat.upper)) begin
      $error("tile %0d pe %0d: pe_last %0b wrong", tiles_checked, p, beat.pe_last);
      errors++;
    end
    if (!beat.pe_last) begin
      upper_due[p] = 1'b1;
      return;
    end
    upper_due[p] = 1'b0;
    pe_seen[p]   = 1'b1;
    beats_seen++;
    wrap_sum = 0;
    lane_sum = 0;
    for (int g = 0; g < outputs; g++) begin
      lane_sum += mod3(tile_exact[base+g]);
      wrap_sum += mod3((tile_exact[base+g] - wrap_bits(tile_exact[base+g], ACC_W)) >>> 32);
    end
    // A corrupted residue on a diagonal step also reaches the lane, so only res_fault is checked.
    if (!tile_fault[tiles_checked*NUM_PE+p] && !dropped &&
        (int'(beat.lane_res) != lane_sum % 3 || int'(beat.wrap_res) != wrap_sum % 3)) begin
      $error("tile %0d pe %0d: lane_res %0d wrap_res %0d, expected %0d %0d", tiles_checked, p,
             beat.lane_res, beat.wrap_res, lane_sum % 3, wrap_sum % 3);
      errors++;
    end
    if (beat.res_fault != tile_fault[tiles_checked*NUM_PE+p]) begin
      $error("tile %0d pe %0d: res_fault %0b", tiles_checked, p, beat.res_fault);
      errors++;
    end
    if (beat.tile_last != (beats_seen == NUM_PE)) begin
      $error("tile %0d: tile_last %0b after %0d PEs", tiles_checked, beat.tile_last, beats_seen);
      errors++;
    end
    if (beats_seen == NUM_PE) begin
      tiles_checked++;
      beats_seen = 0;
      for (int q = 0; q < NUM_PE; q++) pe_seen[q] = 1'b0;
      if (beat.top_pass) plan_decision();
    end
  endtask

  // DROPPED GROUP CHECK
  // The group must drain its top-pass sums plus one prefix of its lower-pass terms, the same
  // prefix for every output and for the residues, so the lengths that fit are narrowed beat by
  // beat. A group whose lower words were held back until the decision has added none of them.
  task automatic check_prefix(input drain_beat_t beat);
    /*verilator no_inline_task*/
    int     p;
    int     group;
    int     top_base;
    int     outputs;
    int     first_output;
    int     value_fits;
    int     res_fits;
    int     first_fit;
    bit     held_back;
    longint sum          [OUTPUTS];
    p = int'(beat.pe);
    group = tiles_checked * NUM_PE + p;
    top_base = (tile_top_round[tiles_checked] * NUM_PE + p) * OUTPUTS;
    outputs = tile_outputs[tiles_checked];
    first_output = int'(beat.upper) * DRAIN_LANES;
    held_back = tile_phase.exists(tiles_checked) && tile_phase[tiles_checked] == PHASE_BEFORE;
    if (!beat.upper) begin
      prefix_fit[p].delete();
      for (int k = 0; k <= term_count[group]; k++) prefix_fit[p].push_back(k == 0 || !held_back);
    end
    for (int g = 0; g < OUTPUTS; g++) sum[g] = tile_exact[top_base+g];
    value_fits = 0;
    res_fits   = 0;
    first_fit  = -1;
    for (int k = 0; k < prefix_fit[p].size(); k++) begin
      if (k > 0) begin
        int term;
        int row;
        term = term_first[group] + k - 1;
        row  = (weight_first[tiles_checked] + term_entry[term]) * OUTPUTS;
        for (int g = 0; g < outputs; g++) sum[g] += term_scale[term] * lower_weight[row+g];
      end
      if (!prefix_fit[p][k]) continue;
      for (int j = 0; j < DRAIN_LANES; j++) begin
        int g;
        g = first_output + j;
        if ($signed(beat.values[j]) != (g < outputs ? wrap_bits(sum[g], ACC_W) : 0)) begin
          prefix_fit[p][k] = 1'b0;
        end
      end
      if (!prefix_fit[p][k]) continue;
      value_fits++;
      if (beat.pe_last && !tile_fault[group]) begin
        int lane_sum;
        int wrap_sum;
        lane_sum = 0;
        wrap_sum = 0;
        for (int g = 0; g < outputs; g++) begin
          lane_sum += mod3(sum[g]);
          wrap_sum += mod3((sum[g] - wrap_bits(sum[g], ACC_W)) >>> 32);
        end
        if (int'(beat.lane_res) != lane_sum % 3 || int'(beat.wrap_res) != wrap_sum % 3) begin
          prefix_fit[p][k] = 1'b0;
          continue;
        end
      end
      res_fits++;
      if (first_fit < 0) first_fit = k;
    end
    if (value_fits == 0) begin
      longint top_value;
      top_value = wrap_bits(tile_exact[top_base+first_output], ACC_W);
      $error("tile %0d pe %0d output %0d: got %0d, top-pass sum %0d, no prefix of %0d terms fits%s",
             tiles_checked, p, first_output, $signed(beat.values[0]), top_value, term_count[group],
             held_back ? " (words held back)" : "");
      errors++;
    end else if (res_fits == 0) begin
      $error("tile %0d pe %0d: dropped group lane_res %0d wrap_res %0d fit no prefix of its sums",
             tiles_checked, p, beat.lane_res, beat.wrap_res);
      errors++;
    end else if (beat.pe_last) begin
      if (first_fit == 0) prefix_none++;
      else if (first_fit == term_count[group]) prefix_whole++;
      else prefix_part++;
    end
  endtask

  // DECISION
  // The accumulator unit decides a few cycles after it takes the last beat of a top round, and the
  // delay here is drawn wide enough that some dropped groups are still in their lower passes and
  // others have already closed. An all-dropped decision clears the bit of a few groups, as the
  // accumulator unit does for groups that hold no output, and the array must stop those too.
  task automatic plan_decision();
    /*verilator no_inline_task*/
    if (decision_tile >= 0 || cut_tile >= 0) begin
      $error("top round %0d drained before the previous decision was driven", tiles_checked - 1);
      errors++;
    end
    decision_tile = tiles_checked;
    settle_at = -1;
    decision_at = -1;
    if (tile_phase[decision_tile] != PHASE_AFTER) begin
      decision_at = cycle + 1 + int'($urandom_range(60, 4));
    end
    decision_all = $urandom_range(99, 0) < all_drop_pct;
    for (int p = 0; p < NUM_PE; p++) begin
      if (decision_all) decision_drop[p] = $urandom_range(15, 0) != 0;
      else decision_drop[p] = $urandom_range(99, 0) < drop_pct;
      tile_drop[tiles_checked*NUM_PE+p] = decision_drop[p] || decision_all;
      if (decision_drop[p]) groups_dropped++;
    end
    decisions++;
    if (decision_all) all_decisions++;
  endtask

  // RUN
  // Feeds every stream and checks every beat until all tiles have drained, or flushes after
  // abort_after cycles when it is positive.
  task automatic run_streams(input int abort_after);
    /*verilator no_inline_task*/
    int start;
    start = cycle;
    row_sent = 0;
    tiles_checked = 0;
    beats_seen = 0;
    for (int p = 0; p < NUM_PE; p++) begin
      word_sent[p] = 0;
      credits[p]   = QUEUE_DEPTH;
      pe_seen[p]   = 1'b0;
      upper_due[p] = 1'b0;
    end
    while (tiles_checked < tile_outputs.size()) begin
      @(posedge clk);
      #1;
      drive_cycle(1'b1);
      @(negedge clk);
      for (int p = 0; p < NUM_PE; p++) if (ring_if.q_pop[p]) credits[p]++;
      if (drain_if.valid && drain_if.ready) check_beat(drain_if.beat);
      for (int p = 0; p < NUM_PE; p++) begin
        if (credits[p] > QUEUE_DEPTH) begin
          $error("pe %0d returned more credits than it had words", p);
          errors++;
          credits[p] = QUEUE_DEPTH;
        end
      end
      if (abort_after > 0 && cycle - start >= abort_after) break;
    end

    // CREDIT BALANCE
    if (abort_after == 0) begin
      repeat (4) begin
        @(posedge clk);
        #1;
        drive_cycle(1'b1);
        @(negedge clk);
        for (int p = 0; p < NUM_PE; p++) if (ring_if.q_pop[p]) credits[p]++;
      end
      for (int p = 0; p < NUM_PE; p++) begin
        if (word_sent[p] != words[p].size() || credits[p] != QUEUE_DEPTH) begin
          $error("pe %0d: %0d of %0d words sent, %0d of %0d credits back", p, word_sent[p],
                 words[p].size(), credits[p], QUEUE_DEPTH);
          errors++;
        end
      end
    end
    $display("streams: %0d tiles drained in %0d cycles, %0d at the issue limit", tiles_checked,
             cycle - start, cycle_bound);
  endtask

  task automatic flush_array();
    /*verilator no_inline_task*/
    @(posedge clk);
    #1;
    drive_cycle(1'b0);
    ctl_if.flush = 1'b1;
    repeat (FLUSH_IDLE_CYCLES) begin
      @(posedge clk);
      #1;
      drive_cycle(1'b0);
    end
    if (!ctl_if.pe_idle) begin
      $error("pe_idle low while flushing");
      errors++;
    end
    ctl_if.flush = 1'b0;
    @(posedge clk);
    #1;
    if (ring_if.ring_ok !== 1'b1 && ring_if.ring_ok !== 1'b0) begin
      $error("ring_ok unknown after flush");
      errors++;
    end
  endtask

  task automatic clear_streams();
    /*verilator no_inline_task*/
    rows.delete();
    row_tile.delete();
    row_closing.delete();
    for (int p = 0; p < NUM_PE; p++) begin
      words[p].delete();
      word_tile[p].delete();
      word_closing[p].delete();
    end
    tile_phase.delete();
    tile_decided.delete();
    rows_left.delete();
    words_left.delete();
    decision_tile = -1;
    cut_tile = -1;
    tile_outputs.delete();
    tile_exact.delete();
    tile_fault.delete();
    tile_top.delete();
    tile_top_round.delete();
    tile_drop.delete();
    lower_weight.delete();
    weight_first.delete();
    term_scale.delete();
    term_entry.delete();
    term_first.delete();
    term_count.delete();
    decision_at = -1;
    cycle_bound = 0;
  endtask

  task automatic expect_idle();
    /*verilator no_inline_task*/
    repeat (20) @(posedge clk);
    #1;
    if (!ctl_if.pe_idle) begin
      $error("pe_idle low after every tile drained");
      errors++;
    end
  endtask

  // SKIP COVERAGE
  always @(posedge clk) begin
    int count;
    count = 0;
    for (int p = 0; p < NUM_PE; p++) count += int'(skipping[p]);
    skip_cycles <= skip_cycles + count;
  end

  // COPY WAIT COVERAGE
  always @(posedge clk) begin
    copy_waiting_q <= rst_n ? copy_waiting : '0;
    if (rst_n) begin
      copy_waits <= copy_waits + $countones(copy_waiting & ~copy_waiting_q);
      copy_wait_cycles <= copy_wait_cycles + $countones(copy_waiting);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "pairings";
    if (!$value$plusargs("name=%s", test_name)) test_name = {"pe_", scenario};
    if (!$value$plusargs("drain_ready=%d", drain_ready_pct)) drain_ready_pct = 70;
    if (!$value$plusargs("row_rate=%d", row_pct)) row_pct = 90;
    if (!$value$plusargs("drop_pct=%d", drop_pct)) drop_pct = 0;
    if (!$value$plusargs("all_drop_pct=%d", all_drop_pct)) all_drop_pct = drop_pct >= 100 ? 100 : 0;
    truncate = $test$plusargs("truncate");
    phases = $test$plusargs("phases");
    decision_at = -1;
    decision_tile = -1;
    settle_at = -1;
    cut_tile = -1;
    row_cut_at = -1;
    word_cut_at = -1;
    decisions = 0;
    all_decisions = 0;
    rows_cut = 0;
    words_cut = 0;
    for (int i = 0; i < 3; i++) phase_count[i] = 0;
    decided_open = 0;
    decided_closed = 0;
    groups_dropped = 0;
    prefix_none = 0;
    prefix_part = 0;
    prefix_whole = 0;
    copy_waits = 0;
    copy_wait_cycles = 0;
    single_position = 0;
    cycle_bound = 0;
    two_rows = $test$plusargs("two_rows");
    for (int s = 0; s < LANES; s++) position_count[s] = 0;
    ctl_if.cfg           = '0;
    ctl_if.start         = 1'b0;
    ctl_if.flush         = 1'b0;
    spec_if.drop_valid   = 1'b0;
    spec_if.drop         = '0;
    spec_if.tile_dropped = 1'b0;
    ring_if.row_valid    = '0;
    ring_if.row          = '0;
    ring_if.q_valid      = '0;
    ring_if.q_pe         = '0;
    ring_if.q_word       = '0;
    drain_if.ready       = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    case (scenario)
      // every precision pairing with skip patterns, two tiles each
      "pairings": begin
        for (int rp = 0; rp < 3; rp++) begin
          for (int qp = 0; qp < 3; qp++) begin
            add_tile(rp, qp, 1'b0, 1 + $urandom_range(2, 0), 2, 1'b0);
            add_tile(rp, qp, 1'b0, 1 + $urandom_range(1, 0), 4, 1'b0);
          end
        end
        run_streams(0);
        for (int s = 0; s < LANES; s++) begin
          if (position_count[s] == 0) begin
            $error("slice position %0d never carried a single nonzero slice", s);
            errors++;
          end
        end
      end
      "depthwise": begin
        for (int prec = 0; prec < 3; prec++) begin
          add_tile(prec, prec, 1'b1, 9, 2, 1'b0);
          add_tile(prec, prec, 1'b1, 4, 4, 1'b0);
        end
        run_streams(0);
      end
      // extreme INT16 and INT8 values overflow the accumulators several times
      "wrap": begin
        add_tile(2, 2, 1'b0, 6, 3, 1'b0);
        add_tile(1, 2, 1'b0, 4, 3, 1'b0);
        add_tile(2, 1, 1'b0, 4, 3, 1'b0);
        add_tile(2, 2, 1'b1, 12, 3, 1'b0);
        run_streams(0);
      end
      "fault": begin
        add_tile(1, 1, 1'b0, 2, 2, 1'b1);
        add_tile(0, 0, 1'b0, 1, 2, 1'b0);
        add_tile(2, 2, 1'b1, 3, 2, 1'b1);
        run_streams(0);
      end
      "flush": begin
        add_tile(1, 1, 1'b0, 3, 2, 1'b0);
        add_tile(0, 1, 1'b0, 3, 2, 1'b0);
        run_streams(150);
        flush_array();
        clear_streams();
        add_tile(1, 0, 1'b0, 2, 2, 1'b0);
        add_tile(2, 1, 1'b0, 2, 4, 1'b0);
        run_streams(0);
      end
      // issue rate with the drain always ready and two rows a cycle
      "rate": begin
        int start;
        add_tile(1, 1, 1'b0, 8, 1, 1'b0);
        add_tile(0, 0, 1'b0, 8, 2, 1'b0);
        add_tile(2, 0, 1'b0, 6, 2, 1'b0);
        add_tile(0, 0, 1'b1, 12, 2, 1'b0);
        start = cycle;
        run_streams(0);
        if (cycle - start > cycle_bound + cycle_bound / 10 + 200) begin
          $error("%0d cycles, above the issue limit of %0d by more than 10%% and 200",
                 cycle - start, cycle_bound);
          errors++;
        end
      end
      // high-first groups of every pairing, between merged tiles
      "high_first": begin
        for (int rp = 0; rp < 3; rp++) begin
          for (int qp = 0; qp < 3; qp++) begin
            add_tile_hf(rp, qp, $urandom_range(70, 1), 2);
            if ($urandom_range(1, 0) == 1)
              add_tile(rp, qp, 1'b0, 1 + $urandom_range(1, 0), 2, 1'b0);
            add_tile_hf(rp, qp, $urandom_range(40, 20), 4);
          end
        end
        run_streams(0);
      end
      // long reductions, so that decisions find groups still in their lower passes
      "spec": begin
        for (int rp = 0; rp < 3; rp++) begin
          for (int qp = 1; qp < 3; qp++) begin
            add_tile_hf(rp, qp, $urandom_range(320, 100), 2);
            if ($urandom_range(1, 0) == 1)
              add_tile(rp, qp, 1'b0, 1 + $urandom_range(1, 0), 2, 1'b0);
            add_tile_hf(rp, qp, $urandom_range(60, 1), 4);
          end
        end
        run_streams(0);
      end
      // all-dropped tiles with the decision before, during and after their lower passes
      "spec_phases": begin
        phases = 1'b1;
        for (int i = 0; i < 12; i++) begin
          int rp;
          rp = $urandom_range(2, 0);
          add_tile_hf(rp, 1 + i % 2, $urandom_range(200, 40), 2);
          if ($urandom_range(2, 0) == 0) add_tile(rp, 1, 1'b0, 1 + $urandom_range(1, 0), 2, 1'b0);
        end
        add_tile_hf(1, 2, $urandom_range(60, 1), 4);
        run_streams(0);
        for (int i = 0; i < 3; i++) begin
          if (phase_count[i] == 0) begin
            $error("no decision in phase %0d", i);
            errors++;
          end
        end
        if (decided_open == 0 || decided_closed == 0) begin
          $error("decisions found %0d groups open and %0d closed, both must occur", decided_open,
                 decided_closed);
          errors++;
        end
      end
      "high_first_flush": begin
        add_tile_hf(1, 1, 50, 2);
        add_tile_hf(0, 2, 30, 2);
        run_streams(300);
        flush_array();
        clear_streams();
        add_tile_hf(2, 1, 33, 2);
        add_tile(1, 1, 1'b0, 2, 2, 1'b0);
        run_streams(0);
      end
      // Short top passes behind banks that drain slowly, so that PEs end a top pass while the
      // other bank still holds a closed tile or the lower round before.
      "copy_wait": begin
        for (int i = 0; i < 8; i++) begin
          int rp;
          rp = $urandom_range(2, 0);
          add_tile(rp, 1 + i % 2, 1'b0, 1 + $urandom_range(1, 0), 2, 1'b0);
          add_tile_hf(rp, 1 + i % 2, $urandom_range(8, 1), 2);
          add_tile_hf(rp, 2 - i % 2, $urandom_range(12, 1), 4);
        end
        run_streams(0);
        if (copy_waits == 0) begin
          $error("no PE ended a top pass while its other bank was held");
          errors++;
        end
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    expect_idle();
    begin
      $display("speculation: %0d decisions, %0d groups dropped, %0d PE cycles skipping", decisions,
               groups_dropped, skip_cycles);
      $display(
          "early end: %0d all-dropped decisions, %0d rows and %0d words cut, phases %0d %0d %0d",
          all_decisions, rows_cut, words_cut, phase_count[PHASE_DURING], phase_count[PHASE_BEFORE],
          phase_count[PHASE_AFTER]);
      $display("decisions met %0d groups in their lower passes and %0d already closed",
               decided_open, decided_closed);
      $display("dropped groups drained %0d top-pass sums alone, %0d partial and %0d whole sums",
               prefix_none, prefix_part, prefix_whole);
      $display("%0d top-pass copies waited for the other bank, %0d PE cycles in all", copy_waits,
               copy_wait_cycles);
      if ($test$plusargs("expect_skip") && (groups_dropped == 0 || skip_cycles == 0)) begin
        $error("no dropped group was stopped in its lower passes");
        errors++;
      end
      if (truncate && all_decisions > 0 && (rows_cut == 0 || words_cut == 0)) begin
        $error("no lower-pass row or word was cut after an all-dropped decision");
        errors++;
      end
    end
    errors += jnp_sva_pkg::failures;
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
