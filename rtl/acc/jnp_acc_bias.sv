// Bias table of two 64-channel windows, claimed per tile and filled by the post-processor.
module jnp_acc_bias
  import jnp_pkg::*;
#(
    parameter int TILE_SLOTS = 4  // tiles the unit holds at once
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,

    // TILES
    input  logic             tile_push,      // tile accepted by the unit
    input  logic             push_eligible,  // the tile may drop groups
    input  logic [DIM_W-7:0] push_window,
    input  logic             tile_end,       // the oldest tile has left the unit
    output logic             head_wait,      // the oldest tile's window is not complete
    output logic             head_bank,

    // REQUESTS
    output logic             req_valid,
    input  logic             req_ready,
    output logic [DIM_W-7:0] req_window,

    // RESPONSES
    input logic                    fwd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A window holds 64 channels, so the slot is the low bits of the channel.
    input logic        [DIM_W-1:0] fwd_channel,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed [     31:0] fwd_bias,
    input logic                    fwd_mult_positive,
    input logic                    fwd_last,

    // LOOKUP
    input  logic                         read_bank,
    input  logic                         read_single,  // every lane reads read_slot
    input  logic [            2:0]       read_group,   // lanes read 8 * read_group + j
    input  logic [            5:0]       read_slot,
    output logic [DRAIN_LANES-1:0][31:0] read_bias,
    output logic [DRAIN_LANES-1:0]       read_usable   // returned with a positive multiplier
);

  localparam int BANKS = 2;
  localparam int ENTRIES = 64;
  localparam int PTR_W = $clog2(TILE_SLOTS);
  localparam int WINDOW_W = DIM_W - 6;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_WAIT,     // claimed, request not yet sent
    BANK_LOADING,
    BANK_FULL
  } bank_state_e;

  typedef struct packed {
    logic signed [31:0] bias;
    logic               usable;
  } entry_t;

  // TILE SLOTS
  // Every tile takes a slot, in issue order, so that the oldest slot is always the tile at the
  // head of the unit. Slots are claimed in order, one a cycle, and a slot of a tile that cannot
  // drop passes without a bank.
  logic        [TILE_SLOTS-1:0]               slot_eligible;
  logic        [TILE_SLOTS-1:0][WINDOW_W-1:0] slot_window;
  logic        [TILE_SLOTS-1:0]               slot_bank;
  logic        [       PTR_W:0]               write_ptr;
  logic        [       PTR_W:0]               claim_ptr;
  logic        [       PTR_W:0]               read_ptr;

  // BANKS
  bank_state_e [     BANKS-1:0]               bank_state;
  logic        [     BANKS-1:0][WINDOW_W-1:0] bank_window;
  logic        [     BANKS-1:0][     PTR_W:0] bank_users;  // claimed tiles that have not left
  entry_t      [     BANKS-1:0][ ENTRIES-1:0] table_entry;
  logic        [     BANKS-1:0][ ENTRIES-1:0] table_present;

  // CLAIM
  logic                                       claim_pending;
  logic                                       claim_eligible;
  logic        [  WINDOW_W-1:0]               claim_window;
  logic        [     BANKS-1:0]               bank_match;
  logic        [     BANKS-1:0]               bank_idle;
  logic                                       claim_go;
  logic                                       claim_retag;
  logic                                       claim_bank;
  logic                                       head_end;
  logic                                       head_eligible;

  assign claim_pending  = claim_ptr != write_ptr;
  assign claim_eligible = slot_eligible[claim_ptr[PTR_W-1:0]];
  assign claim_window   = slot_window[claim_ptr[PTR_W-1:0]];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_match[b] = bank_state[b] != BANK_FREE && bank_window[b] == claim_window;
      bank_idle[b]  = bank_users[b] == '0;
    end
  end

  // A matching bank is shared. Otherwise a bank no waiting tile uses is taken, a free one first.
  always_comb begin
    claim_retag = 1'b0;
    claim_bank  = 1'b0;
    if (bank_match[0]) claim_bank = 1'b0;
    else if (bank_match[1]) claim_bank = 1'b1;
    else begin
      claim_retag = bank_idle != '0;
      if (bank_idle[0] && (bank_state[0] == BANK_FREE || !bank_idle[1] ||
                           bank_state[1] != BANK_FREE)) begin
        claim_bank = 1'b0;
      end else begin
        claim_bank = 1'b1;
      end
    end
  end

  assign claim_go = claim_pending && !start &&
      (!claim_eligible || bank_match != '0 || bank_idle != '0);

  // The head slot leaves with its tile. A tile that cannot drop may leave before its claim.
  assign head_end = tile_end && read_ptr != write_ptr;
  assign head_eligible = read_ptr != write_ptr && slot_eligible[read_ptr[PTR_W-1:0]];
  assign head_bank = slot_bank[read_ptr[PTR_W-1:0]];
  assign head_wait = head_eligible && (claim_ptr == read_ptr || bank_state[head_bank] != BANK_FULL);

  always_ff @(posedge clk) begin
    if (tile_push) begin
      slot_eligible[write_ptr[PTR_W-1:0]] <= push_eligible;
      slot_window[write_ptr[PTR_W-1:0]]   <= push_window;
    end
    if (claim_go && claim_eligible) slot_bank[claim_ptr[PTR_W-1:0]] <= claim_bank;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr <= '0;
      claim_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (tile_push) write_ptr <= write_ptr + 1'b1;
      if (claim_go || head_end && claim_ptr == read_ptr) claim_ptr <= claim_ptr + 1'b1;
      if (head_end) read_ptr <= read_ptr + 1'b1;
    end
  end

  // LOADER
  // One request is outstanding at a time, and the responses fill the bank it was made for.
  logic load_active;
  logic load_bank;
  logic load_pick;

  assign load_pick = bank_state[0] != BANK_WAIT;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_state  <= {BANKS{BANK_FREE}};
      bank_users  <= '0;
      load_active <= 1'b0;
      req_valid   <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic claimed;
        logic released;
        claimed  = claim_go && claim_eligible && claim_bank == b[0];
        released = head_end && head_eligible && head_bank == b[0];
        bank_users[b] <= bank_users[b] + (PTR_W + 1)'(claimed) - (PTR_W + 1)'(released);
      end

      if (req_valid && req_ready) req_valid <= 1'b0;
      if (!load_active && (bank_state[0] == BANK_WAIT || bank_state[1] == BANK_WAIT)) begin
        load_active <= 1'b1;
        load_bank <= load_pick;
        req_valid <= 1'b1;
        req_window <= bank_window[load_pick];
        bank_state[load_pick] <= BANK_LOADING;
      end
      if (load_active && fwd_valid && fwd_last) begin
        load_active <= 1'b0;
        bank_state[load_bank] <= BANK_FULL;
      end

      if (start) begin
        bank_state <= {BANKS{BANK_FREE}};
      end else if (claim_go && claim_eligible && claim_retag) begin
        bank_state[claim_bank]  <= BANK_WAIT;
        bank_window[claim_bank] <= claim_window;
      end
    end
  end

  // TABLE
  // A retagged bank forgets its entries, so a channel the post-processor does not return
  // (at or past OUT_C) never qualifies.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      table_present <= '0;
    end else begin
      if (claim_go && claim_eligible && claim_retag) table_present[claim_bank] <= '0;
      if (load_active && fwd_valid) table_present[load_bank][fwd_channel[5:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load_active && fwd_valid) begin
      table_entry[load_bank][fwd_channel[5:0]] <= '{bias: fwd_bias, usable: fwd_mult_positive};
    end
  end

  // LOOKUP
  // Mode A lanes read eight-aligned runs of channels, so each lane picks among eight entries.
  entry_t single_entry;
  logic   single_present;

  assign single_entry   = table_entry[read_bank][read_slot];
  assign single_present = table_present[read_bank][read_slot];

  always_comb begin
    for (int j = 0; j < DRAIN_LANES; j++) begin
      logic   [5:0] slot;
      entry_t       entry;
      logic         present;
      slot    = {read_group + 3'(j >> 3), 3'(j)};
      entry   = table_entry[read_bank][slot];
      present = table_present[read_bank][slot];
      if (read_single) begin
        entry   = single_entry;
        present = single_present;
      end
      read_bias[j]   = entry.bias;
      read_usable[j] = present && entry.usable;
    end
  end

endmodule
