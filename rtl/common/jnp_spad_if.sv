// One client port of the scratchpad.
interface jnp_spad_if;
  import jnp_pkg::*;

  // REQUEST
  logic                       req_valid;
  logic                       req_ready;
  logic                       req_write;
  logic [   SPAD_WADDR_W-1:0] req_addr;  // word address
  logic [    SPAD_WORD_W-1:0] req_wdata;
  logic [SPAD_WORD_BYTES-1:0] req_wmask;  // byte enables, all ones for a full-word write

  // READ RESPONSE, in request order, SPAD_RD_LATENCY cycles after acceptance
  logic                       rsp_valid;
  logic [    SPAD_WORD_W-1:0] rsp_rdata;
  logic                       rsp_error;  // uncorrectable, data is not to be used

  modport client(
      output req_valid, req_write, req_addr, req_wdata, req_wmask,
      input req_ready, rsp_valid, rsp_rdata, rsp_error
  );
  modport req(output req_valid, req_write, req_addr, req_wdata, req_wmask, input req_ready);
  modport rsp(input rsp_valid, rsp_rdata, rsp_error);
  modport spad(
      input req_valid, req_write, req_addr, req_wdata, req_wmask,
      output req_ready, rsp_valid, rsp_rdata, rsp_error
  );
endinterface
