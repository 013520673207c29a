[tasks]
sequence
bound

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
sequence: read_slang --top jnp_cmd_formal -G CHECK="sequence" jnp_pkg.sv jnp_job_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_dma_if.sv jnp_ctl_if.sv jnp_err_if.sv jnp_ram_1r1w.sv jnp_cmd_check.sv jnp_cmd_fetch.sv jnp_cmd_phase.sv jnp_cmd.sv jnp_regs.sv jnp_cmd_formal.sv
bound: read_slang --top jnp_cmd_formal -G CHECK="bound" jnp_pkg.sv jnp_job_if.sv jnp_csr_if.sv jnp_stats_if.sv jnp_dma_if.sv jnp_ctl_if.sv jnp_err_if.sv jnp_ram_1r1w.sv jnp_cmd_check.sv jnp_cmd_fetch.sv jnp_cmd_phase.sv jnp_cmd.sv jnp_regs.sv jnp_cmd_formal.sv
prep -top jnp_cmd_formal

[files]
rtl/common/jnp_pkg.sv
rtl/common/jnp_job_if.sv
rtl/common/jnp_csr_if.sv
rtl/common/jnp_stats_if.sv
rtl/common/jnp_dma_if.sv
rtl/common/jnp_ctl_if.sv
rtl/common/jnp_err_if.sv
formal/stubs/jnp_ram_1r1w.sv
formal/stubs/jnp_cmd_check.sv
rtl/cmd/jnp_cmd_fetch.sv
rtl/cmd/jnp_cmd_phase.sv
rtl/cmd/jnp_cmd.sv
rtl/regs/jnp_regs.sv
formal/jnp_cmd_formal.sv
