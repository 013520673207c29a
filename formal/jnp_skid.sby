[tasks]
prove

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang --top jnp_skid_formal jnp_skid.sv jnp_skid_formal.sv
prep -top jnp_skid_formal

[files]
rtl/common/jnp_skid.sv
formal/jnp_skid_formal.sv
