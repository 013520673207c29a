// Assertions on the register file.
module jnp_regs_sva
  import jnp_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axil_awready,
    input logic                         s_axil_wready,
    input logic                         s_axil_bvalid,
    input logic                         s_axil_bready,
    input logic       [            1:0] s_axil_bresp,
    input logic                         s_axil_arready,
    input logic                         s_axil_rvalid,
    input logic                         s_axil_rready,
    input logic       [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic       [            1:0] s_axil_rresp,
    input logic                         irq,
    input logic                         fault,
    input logic       [            3:0] irq_status_q,
    input logic       [            3:0] irq_enable_q,
    input logic       [            2:0] fault_status_q,
    input job_state_e                   state_q,
    input logic                         aborting_q,
    input logic                         job_start,
    input logic                         job_abort,
    input logic                         job_done,
    input logic                         job_busy,
    input logic       [           31:0] job_cycles_low,
    input logic                         job_cycles_low_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
      !s_axil_rvalid)
  else begin
    jnp_sva_pkg::failures++;
    $error("a ready or valid is high in reset");
  end

  // RESPONSE HANDSHAKES
  a_b_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else begin
    jnp_sva_pkg::failures++;
    $error("write response withdrawn before bready");
  end
  a_b_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> $stable(s_axil_bresp))
  else begin
    jnp_sva_pkg::failures++;
    $error("write response changed while waiting");
  end
  a_r_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid)
  else begin
    jnp_sva_pkg::failures++;
    $error("read response withdrawn before rready");
  end
  a_r_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else begin
    jnp_sva_pkg::failures++;
    $error("read data changed while waiting");
  end

  // one write and one read outstanding
  a_one_write :
  assert property (s_axil_bvalid |-> !s_axil_awready && !s_axil_wready)
  else begin
    jnp_sva_pkg::failures++;
    $error("a second write accepted while a response waits");
  end
  a_one_read :
  assert property (s_axil_rvalid |-> !s_axil_arready)
  else begin
    jnp_sva_pkg::failures++;
    $error("a second read accepted while data waits");
  end
  a_b_after_both :
  assert property ($rose(s_axil_bvalid) |-> $past(!s_axil_awready) && $past(!s_axil_wready))
  else begin
    jnp_sva_pkg::failures++;
    $error("write response before address and data");
  end

  // INTERRUPT AND FAULT LEVELS
  a_irq_level :
  assert property (irq == |(irq_status_q & irq_enable_q))
  else begin
    jnp_sva_pkg::failures++;
    $error("irq differs from IRQ_STATUS and IRQ_ENABLE");
  end
  a_fault_level :
  assert property (fault == |fault_status_q)
  else begin
    jnp_sva_pkg::failures++;
    $error("fault differs from FAULT_STATUS");
  end

  // JOB CONTROL
  a_start_pulse :
  assert property (job_start |=> !job_start)
  else begin
    jnp_sva_pkg::failures++;
    $error("job start longer than a cycle");
  end
  a_start_from_idle :
  assert property (job_start |-> $past(state_q != JOB_BUSY))
  else begin
    jnp_sva_pkg::failures++;
    $error("job started while busy");
  end
  a_start_busy :
  assert property (job_start |-> state_q == JOB_BUSY)
  else begin
    jnp_sva_pkg::failures++;
    $error("job start without STATE BUSY");
  end
  a_abort_busy :
  assert property (job_abort |-> $past(state_q == JOB_BUSY) && $past(!job_done))
  else begin
    jnp_sva_pkg::failures++;
    $error("abort sent outside a running job");
  end
  a_aborting_busy :
  assert property (aborting_q |-> state_q == JOB_BUSY)
  else begin
    jnp_sva_pkg::failures++;
    $error("ABORTING set while not busy");
  end

  // the command processor is busy from the cycle after the start pulse to its done
  a_busy_agrees :
  assert property ((state_q == JOB_BUSY && !job_start) == job_busy)
  else begin
    jnp_sva_pkg::failures++;
    $error("command processor busy disagrees with STATE");
  end

  // JOB CYCLE CARRY
  a_cycles_carry_flag :
  assert property (job_cycles_low_full == (job_cycles_low == '1))
  else begin
    jnp_sva_pkg::failures++;
    $error("JOB_CYCLES carry flag disagrees with the low word");
  end

  c_doorbell :
  cover property (job_start);
  c_abort :
  cover property (job_abort);

endmodule

bind jnp_regs jnp_regs_sva u_regs_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_bresp       (s_axil_bresp),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rresp       (s_axil_rresp),
    .irq                (irq),
    .fault              (fault),
    .irq_status_q       (irq_status_q),
    .irq_enable_q       (irq_enable_q),
    .fault_status_q     (fault_status_q),
    .state_q            (state_q),
    .aborting_q         (aborting_q),
    .job_start          (job.start),
    .job_abort          (job.abort),
    .job_done           (job.done),
    .job_busy           (job.busy),
    .job_cycles_low     (job_cycles_q[31:0]),
    .job_cycles_low_full(job_cycles_low_full_q)
);
