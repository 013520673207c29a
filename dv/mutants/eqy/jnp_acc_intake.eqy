[gold]
read_slang --top jnp_acc_intake --blackboxed-module jnp_fifo @GOLD@/rtl/common/jnp_pkg.sv @GOLD@/rtl/acc/jnp_acc_pkg.sv @GOLD@/rtl/common/jnp_fifo.sv @GOLD@/rtl/acc/jnp_acc_intake.sv
prep -top jnp_acc_intake

[gate]
read_slang --top jnp_acc_intake --blackboxed-module jnp_fifo @GATE@/rtl/common/jnp_pkg.sv @GATE@/rtl/acc/jnp_acc_pkg.sv @GATE@/rtl/common/jnp_fifo.sv @GATE@/rtl/acc/jnp_acc_intake.sv
prep -top jnp_acc_intake

# The tile queue is the same module on both sides and is kept as a black box, because its
# data bits would otherwise make a thousand partitions.
[match *]
gold-nomatch t1_column_mask

[strategy sat]
use sat
depth 2
