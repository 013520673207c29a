// Settings held in the register file and used by the units.
interface jnp_csr_if;
  import jnp_pkg::*;

  logic [31:0] watchdog_limit;  // cycles per layer, 0 disables
  logic        scrub_en;
  logic [15:0] scrub_interval;  // cycles between scrub reads
  logic [ 7:0] monitor_margin;  // high-first allowance, 1/64 of the merged estimate
  logic [15:0] monitor_threshold;  // minimum estimated saving to change mode, cycles
  logic        spad_init_done;  // from the scratchpad

  modport regs(
      output watchdog_limit, scrub_en, scrub_interval, monitor_margin, monitor_threshold,
      input spad_init_done
  );
  modport cmd(input watchdog_limit, spad_init_done);
  modport spad(input scrub_en, scrub_interval, output spad_init_done);
  modport monitor(input monitor_margin, monitor_threshold);
endinterface
