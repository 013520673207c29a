// Byte realigner between 32-byte units of two differently aligned copies of a row.
module jnp_dma_align
  import jnp_pkg::*;
  import jnp_dma_pkg::*;
#(
    parameter int ADDR_W = CHUNK_W,
    parameter int USER_W = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    purge,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic   [AXI_DATA_W-1:0] in_data,
    input  logic   [AXI_STRB_W-1:0] in_ok,         // byte may be written
    input  logic                    in_row_first,
    input  logic                    in_row_last,
    input  align_t                  in_align,
    input  logic   [    ADDR_W-1:0] in_base,       // output address of the row head
    input  logic   [    USER_W-1:0] in_user,       // goes out with the row tail
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic   [AXI_DATA_W-1:0] out_data,
    output logic   [AXI_STRB_W-1:0] out_mask,
    output logic   [    ADDR_W-1:0] out_addr,
    output logic                    out_tail,
    output logic   [    USER_W-1:0] out_user,
    output logic                    busy
);

  localparam int BYTES = AXI_STRB_W;

  // ROTATE STAGE
  logic                  rot_valid;
  logic [AXI_DATA_W-1:0] rot_data;
  logic [     BYTES-1:0] rot_ok;
  logic                  rot_row_first;
  logic                  rot_row_last;
  logic [     BYTES-1:0] rot_low;  // bytes below rot, taken from the previous unit
  logic [     BYTES-1:0] rot_from_head;
  logic [     BYTES-1:0] rot_to_tail;
  logic                  rot_head_here;  // the first unit of the row holds the head
  logic                  rot_spill;  // the tail spills into one more unit
  logic [    ADDR_W-1:0] rot_base;
  logic [    USER_W-1:0] rot_user;

  logic                  rot_take;
  logic [AXI_DATA_W-1:0] data_turned;
  logic [     BYTES-1:0] ok_turned;
  logic [     BYTES-1:0] low_mask;
  logic [     BYTES-1:0] head_mask;
  logic [     BYTES-1:0] tail_mask;

  always_comb begin
    data_turned = in_data;
    ok_turned   = in_ok;
    for (int level = 0; level < 5; level++) begin
      if (in_align.rot[level]) begin
        data_turned = (data_turned << (8 << level)) | (data_turned >> (AXI_DATA_W - (8 << level)));
        ok_turned   = (ok_turned << (1 << level)) | (ok_turned >> (BYTES - (1 << level)));
      end
    end
    for (int b = 0; b < BYTES; b++) begin
      low_mask[b]  = 5'(b) < in_align.rot;
      head_mask[b] = 5'(b) >= in_align.head;
      tail_mask[b] = 5'(b) <= in_align.tail;
    end
  end

  assign in_ready = !purge && (!rot_valid || rot_take);

  always_ff @(posedge clk) begin
    if (!rst_n || purge) begin
      rot_valid <= 1'b0;
    end else if (in_ready) begin
      rot_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      rot_data <= data_turned;
      rot_ok <= ok_turned;
      rot_row_first <= in_row_first;
      rot_row_last <= in_row_last;
      rot_low <= low_mask;
      rot_from_head <= head_mask;
      rot_to_tail <= tail_mask;
      rot_head_here <= in_align.head >= in_align.rot;
      rot_spill <= in_align.tail < in_align.rot;
      rot_base <= in_base;
      rot_user <= in_user;
    end
  end

  // COMBINE STAGE
  logic                  load_out;
  logic                  spilling;  // emitting the spilled tail of the last row
  logic                  head_pending;  // the head lies in the next output
  logic [AXI_DATA_W-1:0] prev_data;
  logic [     BYTES-1:0] prev_ok;
  logic [     BYTES-1:0] spill_low;
  logic [     BYTES-1:0] spill_from_head;
  logic [     BYTES-1:0] spill_to_tail;
  logic [    ADDR_W-1:0] spill_base;
  logic [    USER_W-1:0] spill_user;

  logic                  is_head;
  logic                  is_tail;
  logic                  skip;
  logic [AXI_DATA_W-1:0] next_data;
  logic [     BYTES-1:0] next_ok;
  logic [     BYTES-1:0] next_mask;
  logic [    ADDR_W-1:0] next_addr;
  logic [    USER_W-1:0] next_user;

  assign load_out = !out_valid || out_ready;
  assign busy = rot_valid || spilling || out_valid;
  assign rot_take = load_out && !spilling && rot_valid;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      next_data[8*b+:8] = rot_low[b] ? prev_data[8*b+:8] : rot_data[8*b+:8];
      next_ok[b] = rot_low[b] ? prev_ok[b] : rot_ok[b];
    end
    is_head = rot_row_first ? rot_head_here : head_pending;
    is_tail = rot_row_last && !rot_spill;
    skip = rot_row_first && !rot_head_here;
    next_mask = next_ok & (is_head ? rot_from_head : '1) & (is_tail ? rot_to_tail : '1);
    next_addr = is_head ? rot_base : out_addr + 1'b1;
    next_user = rot_user;
    if (spilling) begin
      next_data = prev_data;
      is_head = head_pending;
      is_tail = 1'b1;
      skip = 1'b0;
      next_mask = prev_ok & spill_low & (head_pending ? spill_from_head : '1) & spill_to_tail;
      next_addr = head_pending ? spill_base : out_addr + 1'b1;
      next_user = spill_user;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || purge) begin
      out_valid <= 1'b0;
      spilling <= 1'b0;
      head_pending <= 1'b0;
    end else if (load_out) begin
      out_valid <= spilling || (rot_valid && !skip);
      if (spilling) begin
        spilling <= 1'b0;
        head_pending <= 1'b0;
      end else if (rot_valid) begin
        spilling <= rot_row_last && rot_spill;
        head_pending <= skip;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_out && (spilling || (rot_valid && !skip))) begin
      out_data <= next_data;
      out_mask <= next_mask;
      out_addr <= next_addr;
      out_tail <= is_tail;
      out_user <= next_user;
    end
    if (rot_take) begin
      prev_data <= rot_data;
      prev_ok <= rot_ok;
      spill_low <= rot_low;
      spill_from_head <= rot_from_head;
      spill_to_tail <= rot_to_tail;
      spill_base <= rot_base;
      spill_user <= rot_user;
    end
  end

endmodule
