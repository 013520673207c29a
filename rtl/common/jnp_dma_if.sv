// Transfers and descriptor fetches from the command processor to the DMA engine.
interface jnp_dma_if;
  import jnp_pkg::*;

  // TRANSFERS
  logic                   xfer_valid;
  logic                   xfer_ready;
  xfer_t                  xfer;
  logic  [           3:0] xfer_tag;
  logic                   xfer_done;  // one cycle, every byte of the transfer landed
  logic  [           3:0] xfer_done_tag;

  // DESCRIPTOR FETCH
  logic                   desc_valid;
  logic                   desc_ready;
  logic  [AXI_ADDR_W-1:0] desc_addr;  // 256-byte aligned
  logic                   desc_beat_valid;
  logic  [AXI_DATA_W-1:0] desc_beat;
  logic                   desc_beat_last;
  logic                   desc_beat_error;  // response was SLVERR or DECERR

  // DRAIN
  logic                   flush;  // level, stop issuing and drain
  logic                   idle;  // nothing queued and no AXI transaction outstanding

  modport cmd(
      output xfer_valid, xfer, xfer_tag, desc_valid, desc_addr, flush,
      input xfer_ready, xfer_done, xfer_done_tag, desc_ready, desc_beat_valid, desc_beat,
      desc_beat_last, desc_beat_error, idle
  );
  modport dma(
      input xfer_valid, xfer, xfer_tag, desc_valid, desc_addr, flush,
      output xfer_ready, xfer_done, xfer_done_tag, desc_ready, desc_beat_valid, desc_beat,
      desc_beat_last, desc_beat_error, idle
  );
endinterface
