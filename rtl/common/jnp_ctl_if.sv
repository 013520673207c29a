// Layer start, flush and idle between the command processor and the compute units.
interface jnp_ctl_if;
  import jnp_pkg::*;

  layer_t cfg;  // stable from start until done
  logic   start;  // one cycle, compute of cfg begins
  logic   flush;  // level, held until every unit is idle
  logic   done;  // one cycle, every output of the layer has landed
  logic   seq_idle;
  logic   monitor_idle;
  logic   dist_idle;
  logic   pe_idle;
  logic   acc_idle;
  logic   vpu_idle;

  modport cmd(
      output cfg, start, flush,
      input done, seq_idle, monitor_idle, dist_idle, pe_idle, acc_idle, vpu_idle
  );
  modport seq(input cfg, start, flush, output seq_idle);
  modport monitor(input cfg, start, flush, output monitor_idle);
  modport net(input cfg, start, flush, output dist_idle);
  modport pe(input flush, output pe_idle);
  modport acc(input cfg, start, flush, output acc_idle);
  modport vpu(input cfg, start, flush, output done, vpu_idle);
endinterface
