// Error report of one unit, seen by the command processor and the fault logic.
interface jnp_err_if;
  import jnp_pkg::*;

  logic                       valid;  // one cycle a detection
  err_code_e                  code;
  logic      [AXI_ADDR_W-1:0] addr;
  logic      [           3:0] extra;  // further detections in the same cycle, counted only

  modport src(output valid, code, addr, extra);
  modport dst(input valid, code, addr, extra);
endinterface
