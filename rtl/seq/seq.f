rtl/seq/jnp_feed_pkg.sv
rtl/seq/jnp_seq_plan.sv
rtl/seq/jnp_seq_queue.sv
rtl/seq/jnp_seq_fetch.sv
rtl/seq/jnp_seq_act.sv
rtl/seq/jnp_seq_wgt.sv
rtl/seq/jnp_seq.sv
