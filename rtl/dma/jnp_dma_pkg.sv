// Internal types and sizes of the DMA engine.
package jnp_dma_pkg;
  import jnp_pkg::*;

  // SIZES
  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;  // memory beat address
  localparam int CHUNK_W = SPAD_ADDR_W - 5;  // scratchpad address of a 32-byte chunk
  localparam int ROW_BEATS_W = 12;  // beats of a row, minus one
  localparam int ROW_WORDS_W = 13;  // scratchpad words of a row, minus one
  localparam int RD_SLOT_W = 5;
  localparam int WR_ID_W = 4;
  localparam int ROB_DEPTH = DMA_RD_BURSTS * AXI_MAX_BEATS;  // 384 beats
  localparam int ROB_ADDR_W = RD_SLOT_W + 4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0010;

  // BYTE ALIGNMENT OF A ROW
  // The realigner turns input unit m into output unit m + q by a left rotation of rot bytes.
  typedef struct packed {
    logic [4:0] rot;
    logic [4:0] head;  // offset of the first row byte in its output unit
    logic [4:0] tail;  // offset of the last row byte in its output unit
  } align_t;

  // ROW OF A TRANSFER
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  ext_addr;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    logic [15:0]            size_m1;
    logic                   xfer_last;
    logic [3:0]             tag;
  } row_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  ext_addr;
    logic [SPAD_ADDR_W-1:0] spad_addr;
    logic [ROW_BEATS_W-1:0] beats_m1;
    logic [ROW_WORDS_W-1:0] words_m1;
    align_t                 align;
    logic                   xfer_last;
    logic [3:0]             tag;
  } row_plan_t;

  // AXI BURST OF A ROW
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [3:0]             len_m1;
    logic                   row_first;
    logic                   row_last;
    logic                   xfer_last;  // last burst of the transfer
    logic [3:0]             tag;
    align_t                 align;
    logic [CHUNK_W-1:0]     chunk;      // scratchpad chunk of the row head
  } burst_t;

  // BEAT FROM THE REORDER BUFFER TO THE LOAD WRITER
  typedef struct packed {
    logic               row_first;
    logic               row_last;
    logic               xfer_last;
    logic [3:0]         tag;
    align_t             align;
    logic [CHUNK_W-1:0] chunk;
  } beat_info_t;

endpackage
