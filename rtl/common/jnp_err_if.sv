// Error report of one unit, seen by the command processor and the fault logic.
interface jnp_err_if;
  import jnp_pkg::*;

  logic                       valid;    // one cycle a detection
  err_code_e                  code;
  logic [AXI_ADDR_W-1:0]      addr;

  modport src(output valid, code, addr);
  modport dst(input valid, code, addr);
endinterface
