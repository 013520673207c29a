rtl/common/jnp_secded_pkg.sv
rtl/common/jnp_secded137_enc.sv
rtl/common/jnp_secded137_dec.sv
rtl/common/jnp_secded39_enc.sv
rtl/common/jnp_secded39_dec.sv
rtl/common/jnp_ram_sp.sv
rtl/common/jnp_ram_1r1w.sv
rtl/common/jnp_fifo.sv
rtl/common/jnp_skid.sv
-f rtl/common/macros_sim.f
rtl/sva/jnp_common_sva.sv
dv/unit/common/jnp_secded_bench.sv
dv/unit/common/jnp_secded_tb.sv
dv/unit/common/jnp_queue_bench.sv
dv/unit/common/jnp_queue_tb.sv
dv/unit/common/jnp_ram_sp_bench.sv
dv/unit/common/jnp_ram_sp_tb.sv
dv/unit/common/jnp_ram_1r1w_bench.sv
dv/unit/common/jnp_ram_1r1w_tb.sv
