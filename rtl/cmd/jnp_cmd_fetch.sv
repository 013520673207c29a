// Descriptor ring walk, fetch ahead and handoff to validation.
module jnp_cmd_fetch
  import jnp_pkg::*;
#(
    parameter int SLOTS = 4  // descriptors fetched ahead of validation
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic                  job_start,
    input logic [AXI_ADDR_W-1:8] ring_base,  // 256-byte aligned
    input logic [          15:0] ring_size,
    input logic [          15:0] ring_head,
    input logic [          15:0] ring_tail,
    input logic                  init_done,
    input logic                  stop,

    // DMA DESCRIPTOR PORT
    output logic                  desc_valid,
    input  logic                  desc_ready,
    output logic [AXI_ADDR_W-1:0] desc_addr,
    input  logic                  beat_valid,
    input  logic [AXI_DATA_W-1:0] beat,
    input  logic                  beat_last,
    input  logic                  beat_error,

    // VALIDATION
    output logic                    check_start,
    output logic [DESC_BYTES*8-1:0] desc,
    output logic                    before_tail,
    input  logic                    check_done,
    input  logic                    check_fail,

    // HANDOFF
    output logic ready,  // validated descriptor waiting
    input logic take,
    output logic [AXI_ADDR_W-1:0] entry_addr,  // entry after the last one taken
    output logic [AXI_ADDR_W-1:0] head_addr,  // head entry of a job starting now
    output logic [15:0] next_index,  // entry after the last one taken
    output logic fetch_error,  // one cycle, the entry at entry_addr read with an error
    output logic [$clog2(DESC_BEATS)-1:0] fetch_extra,  // its further failing beats
    output logic quiet  // no fetch offered or in flight
);

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_INIT,
    FETCH_WAIT,
    FETCH_READ,
    FETCH_LOAD,
    FETCH_CHECK,
    FETCH_READY,
    FETCH_STOP
  } fetch_state_e;

  localparam int BEAT_INDEX_W = $clog2(DESC_BEATS);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int LAST_BIT = 4;  // LAST in word 0 of the descriptor

  // JOB
  fetch_state_e                                    state_q;
  logic         [  AXI_ADDR_W-1:8]                 base_q;
  logic         [            15:0]                 last_index_q;  // RING_SIZE - 1
  logic         [            15:0]                 head_q;
  logic         [            15:0]                 tail_q;
  logic         [  AXI_ADDR_W-1:8]                 head_entry;

  // ISSUE
  logic                                            issue_on_q;
  logic         [            15:0]                 issue_index_q;
  logic         [  AXI_ADDR_W-1:8]                 issue_entry_q;
  logic                                            desc_valid_q;
  logic         [     COUNT_W-1:0]                 slots_used_q;
  logic         [     COUNT_W-1:0]                 in_flight_q;
  logic                                            offer;
  logic                                            handshake;
  logic         [            15:0]                 issue_index_next;

  // LANDING
  logic         [      SLOT_W-1:0]                 land_slot_q;
  logic         [BEAT_INDEX_W-1:0]                 land_beat_q;
  logic         [       SLOTS-1:0]                 slot_full_q;
  logic         [       SLOTS-1:0][BEAT_INDEX_W:0] slot_fails_q;  // failing beats
  logic                                            land_last_seen;

  // CONSUMPTION
  logic         [      SLOT_W-1:0]                 read_slot_q;
  logic         [BEAT_INDEX_W-1:0]                 read_beat_q;
  logic                                            read_valid_q;
  logic         [BEAT_INDEX_W-1:0]                 read_index_q;
  logic         [  AXI_DATA_W-1:0]                 read_data;
  logic                                            read_en;
  logic                                            slot_free;
  logic         [  AXI_ADDR_W-1:8]                 entry_q;
  logic         [            15:0]                 next_index_q;
  logic                                            check_start_q;
  logic                                            fetch_error_q;
  logic         [BEAT_INDEX_W-1:0]                 fetch_extra_q;
  logic         [  DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_q;

  assign head_entry = ring_base + (AXI_ADDR_W - 8)'(ring_head);

  // ISSUE
  // Entries are fetched ahead up to the one before RING_TAIL, and no further once a LAST
  // descriptor has landed. Entries past the LAST one are read and dropped.
  assign offer = issue_on_q && !desc_valid_q && slots_used_q != COUNT_W'(SLOTS) && !stop &&
      !job_start;
  assign handshake = desc_valid_q && desc_ready;
  assign issue_index_next = issue_index_q == last_index_q ? 16'd0 : issue_index_q + 16'd1;
  assign land_last_seen = beat_valid && land_beat_q == '0 && !beat_error && beat[LAST_BIT];
  assign slot_free = state_q == FETCH_READ && read_beat_q == BEAT_INDEX_W'(DESC_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_on_q <= 1'b0;
      issue_index_q <= '0;
      issue_entry_q <= '0;
      desc_valid_q <= 1'b0;
      slots_used_q <= '0;
      in_flight_q <= '0;
    end else if (job_start) begin
      issue_on_q <= 1'b0;
      issue_index_q <= ring_head;
      issue_entry_q <= head_entry;
      desc_valid_q <= 1'b0;
      slots_used_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (state_q == FETCH_INIT && init_done && !stop) issue_on_q <= 1'b1;
      if (stop || land_last_seen || (handshake && issue_index_next == tail_q)) issue_on_q <= 1'b0;

      if (stop) begin
        desc_valid_q <= 1'b0;
      end else if (offer) begin
        desc_valid_q <= 1'b1;
      end else if (desc_ready) begin
        desc_valid_q <= 1'b0;
      end

      if (handshake) begin
        issue_index_q <= issue_index_next;
        issue_entry_q <= issue_index_q == last_index_q ? base_q : issue_entry_q + 1'b1;
      end

      slots_used_q <= slots_used_q + COUNT_W'(offer) - COUNT_W'(slot_free);
      in_flight_q  <= in_flight_q + COUNT_W'(handshake) - COUNT_W'(beat_valid && beat_last);
    end
  end

  // LANDING
  // Beats of every fetch arrive in issue order. While the job stops, the DMA drops them, and
  // the next job starts from empty slots.
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      land_slot_q  <= '0;
      land_beat_q  <= '0;
      slot_full_q  <= '0;
      slot_fails_q <= '0;
    end else begin
      if (beat_valid) begin
        land_beat_q <= beat_last ? '0 : land_beat_q + 1'b1;
        if (land_beat_q == '0) slot_fails_q[land_slot_q] <= (BEAT_INDEX_W + 1)'(beat_error);
        else if (beat_error) slot_fails_q[land_slot_q] <= slot_fails_q[land_slot_q] + 1'b1;
        if (beat_last) begin
          slot_full_q[land_slot_q] <= 1'b1;
          land_slot_q <= land_slot_q + 1'b1;
        end
      end
      if (slot_free) slot_full_q[read_slot_q] <= 1'b0;
    end
  end

  jnp_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SLOTS * DESC_BEATS)
  ) u_beats (
      .clk  (clk),
      .we   (beat_valid),
      .waddr({land_slot_q, land_beat_q}),
      .wdata(beat),
      .re   (read_en),
      .raddr({read_slot_q, read_beat_q}),
      .rdata(read_data)
  );

  // CONSUMPTION
  assign read_en = state_q == FETCH_READ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FETCH_IDLE;
      base_q <= '0;
      last_index_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      entry_q <= '0;
      next_index_q <= '0;
      read_slot_q <= '0;
      read_beat_q <= '0;
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      check_start_q <= 1'b0;
      fetch_error_q <= 1'b0;
      fetch_extra_q <= '0;
    end else begin
      check_start_q <= 1'b0;
      fetch_error_q <= 1'b0;
      read_valid_q  <= read_en;
      read_index_q  <= read_beat_q;

      if (job_start) begin
        state_q <= FETCH_INIT;
        base_q <= ring_base;
        last_index_q <= ring_size - 16'd1;
        head_q <= ring_head;
        tail_q <= ring_tail;
        entry_q <= head_entry;
        read_slot_q <= '0;
        read_beat_q <= '0;
      end else if (stop) begin
        state_q <= (state_q == FETCH_IDLE) ? FETCH_IDLE : FETCH_STOP;
      end else begin
        case (state_q)
          FETCH_INIT: begin
            next_index_q <= (head_q == last_index_q) ? 16'd0 : head_q + 16'd1;
            if (init_done) state_q <= FETCH_WAIT;
          end

          // An entry read with an error is reported here, in ring order, so that an error on an
          // entry past the LAST one never reaches the job. Its other failing beats count as
          // later errors.
          FETCH_WAIT: begin
            if (slot_full_q[read_slot_q] && slot_fails_q[read_slot_q] != '0) begin
              fetch_error_q <= 1'b1;
              fetch_extra_q <= BEAT_INDEX_W'(slot_fails_q[read_slot_q] - 1'b1);
              state_q <= FETCH_STOP;
            end else if (slot_full_q[read_slot_q]) begin
              read_beat_q <= '0;
              state_q <= FETCH_READ;
            end
          end

          FETCH_READ: begin
            read_beat_q <= read_beat_q + 1'b1;
            if (slot_free) begin
              read_slot_q <= read_slot_q + 1'b1;
              state_q <= FETCH_LOAD;
            end
          end

          FETCH_LOAD: begin
            check_start_q <= 1'b1;
            state_q <= FETCH_CHECK;
          end

          FETCH_CHECK: begin
            if (check_done) state_q <= check_fail ? FETCH_STOP : FETCH_READY;
          end

          // After a LAST descriptor entry_q and next_index both stay on the entry that follows
          // it, which an abort or a watchdog reports once the LAST layer has finished.
          FETCH_READY: begin
            if (take) begin
              entry_q <= (next_index_q == 16'd0) ? base_q : entry_q + 1'b1;
              if (desc_q[0][LAST_BIT]) begin
                state_q <= FETCH_STOP;
              end else begin
                next_index_q <= (next_index_q == last_index_q) ? 16'd0 : next_index_q + 16'd1;
                state_q <= FETCH_WAIT;
              end
            end
          end

          default: ;
        endcase
      end
    end
  end

  // DESCRIPTOR BEATS
  always_ff @(posedge clk) begin
    if (read_valid_q) desc_q[read_index_q] <= read_data;
  end

  // OUTPUTS
  assign desc_valid = desc_valid_q;
  assign desc_addr = {issue_entry_q, 8'h0};
  assign check_start = check_start_q;
  assign desc = desc_q;
  assign before_tail = next_index_q == tail_q;
  assign ready = state_q == FETCH_READY;
  assign entry_addr = {entry_q, 8'h0};
  assign head_addr = {head_entry, 8'h0};
  assign next_index = next_index_q;
  assign fetch_error = fetch_error_q;
  assign fetch_extra = fetch_extra_q;
  assign quiet = !desc_valid_q && in_flight_q == '0;

endmodule
