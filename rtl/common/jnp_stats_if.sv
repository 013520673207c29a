// Event counts from the units into the counter registers.
interface jnp_stats_if;
  import jnp_pkg::*;

  logic [ 4:0] spad_ce;  // single-bit corrections this cycle
  logic [ 3:0] acc_ce;
  logic [15:0] skip_act;  // activation slices skipped this cycle
  logic [15:0] skip_wgt;  // weight slices skipped this cycle
  logic        tile_mode_a;  // one tile started in each, one cycle
  logic        tile_mode_w;
  logic        tile_merged;
  logic        tile_high_first;
  logic [ 6:0] groups_dropped;  // output groups dropped by speculation this cycle
  logic        monitor_report;  // one cycle, the monitor fields below are valid
  logic [15:0] monitor_super_tile;  // index of the super-tile within its layer
  logic [31:0] monitor_zeros_act;  // zero slices of its activation words
  logic [31:0] monitor_zeros_wgt;  // zero slices of its weight words
  logic [31:0] monitor_estimate_a;  // estimated cycles in mode A, merged order
  logic [31:0] monitor_estimate_w;  // estimated cycles in mode W, merged order

  modport regs(
      input spad_ce, acc_ce, skip_act, skip_wgt, tile_mode_a, tile_mode_w, tile_merged,
      tile_high_first, groups_dropped, monitor_report, monitor_super_tile, monitor_zeros_act,
      monitor_zeros_wgt, monitor_estimate_a, monitor_estimate_w
  );
  modport spad(output spad_ce);
  modport acc(output acc_ce, groups_dropped);
  modport net(output skip_act, skip_wgt);
  modport seq(output tile_mode_a, tile_mode_w, tile_merged, tile_high_first);
  modport monitor(
      output monitor_report, monitor_super_tile, monitor_zeros_act, monitor_zeros_wgt,
      monitor_estimate_a, monitor_estimate_w
  );
endinterface
