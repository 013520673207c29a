[tasks]
prove

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top jnp_pe_credit_formal jnp_pkg.sv jnp_ram_1r1w.sv jnp_pe_decode.sv jnp_pe_mac.sv jnp_pe.sv jnp_pe_credit_formal.sv
prep -top jnp_pe_credit_formal

[files]
rtl/common/jnp_pkg.sv
formal/stubs/jnp_ram_1r1w.sv
rtl/pe/jnp_pe_decode.sv
rtl/pe/jnp_pe_mac.sv
rtl/pe/jnp_pe.sv
formal/jnp_pe_credit_formal.sv
