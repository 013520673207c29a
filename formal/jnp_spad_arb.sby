[tasks]
scrub
client

[options]
scrub: mode prove
client: mode prove
client: depth 36
timeout 600

[engines]
scrub: abc pdr
client: smtbmc yices

[script]
scrub: read_slang --top jnp_spad_arb_formal -G WATCH_SCRUB=1 jnp_pkg.sv jnp_secded_pkg.sv jnp_secded137_enc.sv jnp_secded137_dec.sv jnp_spad_arb.sv jnp_spad_bank.sv jnp_spad_arb_formal.sv
client: read_slang --top jnp_spad_arb_formal -G WATCH_SCRUB=0 jnp_pkg.sv jnp_secded_pkg.sv jnp_secded137_enc.sv jnp_secded137_dec.sv jnp_spad_arb.sv jnp_spad_bank.sv jnp_spad_arb_formal.sv
prep -top jnp_spad_arb_formal

[files]
rtl/common/jnp_pkg.sv
rtl/common/jnp_secded_pkg.sv
rtl/common/jnp_secded137_enc.sv
formal/stubs/jnp_secded137_dec.sv
rtl/spad/jnp_spad_arb.sv
rtl/spad/jnp_spad_bank.sv
formal/jnp_spad_arb_formal.sv
