// Job control between the register file and the command processor.
interface jnp_job_if;
  import jnp_pkg::*;

  // REGISTERS TO COMMAND PROCESSOR
  logic                       start;  // doorbell accepted, one cycle
  logic      [AXI_ADDR_W-1:0] ring_base;
  logic      [          15:0] ring_size;
  logic      [          15:0] ring_head;  // first entry of the job
  logic      [          15:0] ring_tail;  // tail written by the doorbell
  logic                       abort;  // one cycle, only while busy

  // COMMAND PROCESSOR TO REGISTERS
  logic                       busy;
  logic                       done;  // one cycle, job ended
  logic                       failed;  // with done
  err_code_e                  err_code;  // with done, first error of the job
  logic      [           7:0] err_sub;
  logic      [AXI_ADDR_W-1:0] err_addr;
  logic      [          15:0] err_later;  // errors after the first, saturating
  logic      [          15:0] new_head;  // with done

  modport regs(
      output start, ring_base, ring_size, ring_head, ring_tail, abort,
      input busy, done, failed, err_code, err_sub, err_addr, err_later, new_head
  );

  modport cmd(
      input start, ring_base, ring_size, ring_head, ring_tail, abort,
      output busy, done, failed, err_code, err_sub, err_addr, err_later, new_head
  );
endinterface
