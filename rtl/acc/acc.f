rtl/acc/jnp_acc_pkg.sv
rtl/acc/jnp_acc_intake.sv
rtl/acc/jnp_acc_sram.sv
rtl/acc/jnp_acc_residue.sv
rtl/acc/jnp_acc_bias.sv
rtl/acc/jnp_acc_spec.sv
rtl/acc/jnp_acc.sv
