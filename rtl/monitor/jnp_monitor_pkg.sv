// Widths and the super-tile tally shared by the parts of the sparsity monitor.
package jnp_monitor_pkg;

  localparam int COUNT_W = 32;
  localparam int INDEX_W = 16;
  localparam int PENDING_DEPTH = 4;  // finished super-tiles held per stream

  typedef struct packed {
    logic [COUNT_W-1:0] act_words;
    logic [COUNT_W-1:0] act_zeros;
    logic [COUNT_W-1:0] wgt_words;
    logic [COUNT_W-1:0] wgt_zeros;
  } tally_t;

endpackage
