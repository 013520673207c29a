// Descriptor ring walk and fetch.
module jnp_cmd_fetch
  import jnp_pkg::*;
(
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
    output logic                  ready,       // validated descriptor waiting
    input  logic                  take,
    output logic [AXI_ADDR_W-1:0] entry_addr,  // descriptor in the slot, or the next one
    output logic [AXI_ADDR_W-1:0] head_addr,   // head entry of a job starting now
    output logic [          15:0] next_index   // entry after the last one taken
);

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_INIT,
    FETCH_ISSUE,
    FETCH_REQUEST,
    FETCH_BEATS,
    FETCH_CHECK,
    FETCH_READY,
    FETCH_STOP
  } fetch_state_e;

  localparam int BEAT_INDEX_W = $clog2(DESC_BEATS);

  fetch_state_e state_q;
  logic [AXI_ADDR_W-1:8] base_q;
  logic [15:0] last_index_q;  // RING_SIZE - 1
  logic [15:0] head_q;
  logic [15:0] tail_q;
  logic [AXI_ADDR_W-1:8] entry_q;
  logic [15:0] next_index_q;
  logic desc_valid_q;
  logic check_start_q;
  logic [BEAT_INDEX_W-1:0] beat_index_q;
  logic [DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_q;
  logic [AXI_ADDR_W-1:8] head_entry;

  assign head_entry = ring_base + (AXI_ADDR_W - 8)'(ring_head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FETCH_IDLE;
      base_q <= '0;
      last_index_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      entry_q <= '0;
      next_index_q <= '0;
      desc_valid_q <= 1'b0;
      check_start_q <= 1'b0;
      beat_index_q <= '0;
    end else begin
      check_start_q <= 1'b0;

      if (job_start) begin
        state_q <= FETCH_INIT;
        base_q <= ring_base;
        last_index_q <= ring_size - 16'd1;
        head_q <= ring_head;
        tail_q <= ring_tail;
        entry_q <= head_entry;
        desc_valid_q <= 1'b0;
      end else if (stop) begin
        state_q <= (state_q == FETCH_IDLE) ? FETCH_IDLE : FETCH_STOP;
        desc_valid_q <= 1'b0;
      end else begin
        case (state_q)
          FETCH_INIT: begin
            next_index_q <= (head_q == last_index_q) ? 16'd0 : head_q + 16'd1;
            if (init_done) state_q <= FETCH_ISSUE;
          end

          FETCH_ISSUE: begin
            desc_valid_q <= 1'b1;
            state_q <= FETCH_REQUEST;
          end

          FETCH_REQUEST: begin
            if (desc_ready) begin
              desc_valid_q <= 1'b0;
              beat_index_q <= '0;
              state_q <= FETCH_BEATS;
            end
          end

          // The DMA has already reported an errored beat on its own error port.
          FETCH_BEATS: begin
            if (beat_valid) begin
              beat_index_q <= beat_index_q + 1'b1;
              if (beat_error) begin
                state_q <= FETCH_STOP;
              end else if (beat_last) begin
                check_start_q <= 1'b1;
                state_q <= FETCH_CHECK;
              end
            end
          end

          FETCH_CHECK: begin
            if (check_done) state_q <= check_fail ? FETCH_STOP : FETCH_READY;
          end

          FETCH_READY: begin
            // After a LAST descriptor next_index stays on the entry that follows it.
            if (take && desc_q[0][4]) begin
              state_q <= FETCH_STOP;
            end else if (take) begin
              next_index_q <= (next_index_q == last_index_q) ? 16'd0 : next_index_q + 16'd1;
              entry_q <= (next_index_q == 16'd0) ? base_q : entry_q + 1'b1;
              state_q <= FETCH_ISSUE;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // descriptor beats
  always_ff @(posedge clk) begin
    if (state_q == FETCH_BEATS && beat_valid && !beat_error) begin
      desc_q[beat_index_q] <= beat;
    end
  end

  assign desc_valid = desc_valid_q;
  assign desc_addr = {entry_q, 8'h0};
  assign check_start = check_start_q;
  assign desc = desc_q;
  assign before_tail = next_index_q == tail_q;
  assign ready = state_q == FETCH_READY;
  assign entry_addr = {entry_q, 8'h0};
  assign head_addr = {head_entry, 8'h0};
  assign next_index = next_index_q;

endmodule
