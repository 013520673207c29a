// Layer phases, fences and transfer issue.
module jnp_cmd_phase
  import jnp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic stop,

    // VALIDATED DESCRIPTOR
    input  logic                    desc_ready,
    output logic                    desc_take,
    input  layer_t                  desc_layer,
    input  xfer_t  [XFER_SLOTS-1:0] desc_xfer,
    input  logic   [XFER_SLOTS-1:0] desc_xfer_en,

    // TRANSFERS
    output logic        xfer_valid,
    input  logic        xfer_ready,
    output xfer_t       xfer,
    output logic  [3:0] xfer_tag,
    input  logic        xfer_done,
    input  logic  [3:0] xfer_done_tag,

    // COMPUTE
    output layer_t cfg,
    output logic   compute_start,
    input  logic   compute_done,

    // PROGRESS
    output logic                  layer_finished,  // store phase of a layer finished
    output logic                  job_finished,    // and it was the LAST layer
    output logic                  oldest_valid,
    output logic [AXI_ADDR_W-1:0] oldest_addr
);

  localparam int TAG_STORE = 2;  // tag is {1'b0, store, slot}
  localparam int OUTSTANDING_W = $clog2(XFER_SLOTS + 1);

  typedef logic [XFER_SLOTS-1:0] slot_mask_t;

  function automatic logic [1:0] first_slot(input slot_mask_t mask);
    first_slot = '0;
    for (int t = XFER_SLOTS - 1; t >= 0; t--) begin
      if (mask[t]) first_slot = 2'(t);
    end
  endfunction

  // LOAD STAGE
  logic load_valid_q;
  layer_t load_layer_q;
  xfer_t [XFER_SLOTS-1:0] load_xfer_q;
  slot_mask_t load_pending_q;
  slot_mask_t load_stores_q;
  logic load_go_q;
  logic [OUTSTANDING_W-1:0] load_outstanding_q;
  logic load_fence_ok;
  logic load_finished;

  // COMPUTE STAGE
  logic comp_valid_q;
  layer_t comp_layer_q;
  xfer_t [XFER_SLOTS-1:0] comp_xfer_q;
  slot_mask_t comp_stores_q;
  logic comp_started_q;
  logic comp_done_q;
  logic comp_fence_ok;
  logic start_q;

  // STORE STAGE
  logic store_valid_q;
  xfer_t [XFER_SLOTS-1:0] store_xfer_q;
  slot_mask_t store_pending_q;
  logic [OUTSTANDING_W-1:0] store_outstanding_q;
  logic store_last_q;
  logic [AXI_ADDR_W-1:0] store_addr_q;
  logic store_finished;

  // TRANSFER ISSUE
  logic out_valid_q;
  xfer_t out_xfer_q;
  logic [3:0] out_tag_q;
  logic out_free;
  logic issue_store;
  logic issue_load;
  logic [1:0] store_slot;
  logic [1:0] load_slot;
  logic load_done_in;
  logic store_done_in;

  // Loads wait for the compute or store phase of every earlier layer still in flight.
  assign load_fence_ok =
      !(load_layer_q.fence_load_after_compute && comp_valid_q && !comp_done_q) &&
      !(load_layer_q.fence_load_after_store && (comp_valid_q || store_valid_q));
  assign comp_fence_ok = !comp_layer_q.fence_compute_after_store || !store_valid_q;

  assign out_free = !out_valid_q || xfer_ready;
  assign store_slot = first_slot(store_pending_q);
  assign load_slot = first_slot(load_pending_q);
  assign issue_store = !stop && out_free && store_valid_q && |store_pending_q;
  assign issue_load = !stop && out_free && !issue_store && load_valid_q && load_go_q &&
      |load_pending_q;
  assign load_done_in = xfer_done && !xfer_done_tag[TAG_STORE];
  assign store_done_in = xfer_done && xfer_done_tag[TAG_STORE];

  assign load_finished = load_valid_q && load_go_q && load_pending_q == '0 &&
      load_outstanding_q == '0;
  assign store_finished = store_valid_q && store_pending_q == '0 && store_outstanding_q == '0;
  assign desc_take = !stop && desc_ready && !load_valid_q;

  // An offer is withdrawn when the job stops, in the cycle flush rises, since the DMA then
  // takes no new transfer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
    end else begin
      if (stop || job_start) begin
        out_valid_q <= 1'b0;
      end else if (issue_store) begin
        out_valid_q <= 1'b1;
        out_tag_q   <= {2'b01, store_slot};
      end else if (issue_load) begin
        out_valid_q <= 1'b1;
        out_tag_q   <= {2'b00, load_slot};
      end else if (xfer_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_store) out_xfer_q <= store_xfer_q[store_slot];
    else if (issue_load) out_xfer_q <= load_xfer_q[load_slot];
  end

  // STAGE CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      load_valid_q <= 1'b0;
      load_pending_q <= '0;
      load_stores_q <= '0;
      load_go_q <= 1'b0;
      load_outstanding_q <= '0;
      comp_valid_q <= 1'b0;
      comp_stores_q <= '0;
      comp_started_q <= 1'b0;
      comp_done_q <= 1'b0;
      start_q <= 1'b0;
      store_valid_q <= 1'b0;
      store_pending_q <= '0;
      store_outstanding_q <= '0;
      store_last_q <= 1'b0;
      store_addr_q <= '0;
    end else begin
      start_q <= 1'b0;

      // outstanding transfers
      load_outstanding_q <= load_outstanding_q + OUTSTANDING_W'(issue_load) -
          OUTSTANDING_W'(load_done_in);
      store_outstanding_q <= store_outstanding_q + OUTSTANDING_W'(issue_store) -
          OUTSTANDING_W'(store_done_in);
      if (issue_load) load_pending_q[load_slot] <= 1'b0;
      if (issue_store) store_pending_q[store_slot] <= 1'b0;

      if (!stop) begin
        // validated descriptor into the load stage
        if (desc_take) begin
          load_valid_q <= 1'b1;
          load_pending_q <= desc_xfer_en & ~{desc_xfer[3].store, desc_xfer[2].store,
                                             desc_xfer[1].store, desc_xfer[0].store};
          load_stores_q <= desc_xfer_en & {desc_xfer[3].store, desc_xfer[2].store,
                                           desc_xfer[1].store, desc_xfer[0].store};
          load_go_q <= 1'b0;
        end else if (load_valid_q && !load_go_q && load_fence_ok) begin
          load_go_q <= 1'b1;
        end

        // load stage into the compute stage
        if (load_finished && !comp_valid_q) begin
          load_valid_q <= 1'b0;
          comp_valid_q <= 1'b1;
          comp_stores_q <= load_stores_q;
          comp_started_q <= 1'b0;
          comp_done_q <= 1'b0;
        end else if (comp_valid_q && !comp_started_q && comp_fence_ok) begin
          comp_started_q <= 1'b1;
          start_q <= 1'b1;
        end else if (comp_started_q && compute_done) begin
          comp_done_q <= 1'b1;
        end

        // compute stage into the store stage
        if (comp_valid_q && comp_done_q && !store_valid_q) begin
          comp_valid_q <= 1'b0;
          store_valid_q <= 1'b1;
          store_pending_q <= comp_stores_q;
          store_last_q <= comp_layer_q.last;
          store_addr_q <= comp_layer_q.desc_addr;
        end

        if (store_finished) store_valid_q <= 1'b0;
      end
    end
  end

  // stage contents
  always_ff @(posedge clk) begin
    if (desc_take) begin
      load_layer_q <= desc_layer;
      load_xfer_q  <= desc_xfer;
    end
    if (!stop && load_finished && !comp_valid_q) begin
      comp_layer_q <= load_layer_q;
      comp_xfer_q  <= load_xfer_q;
    end
    if (!stop && comp_valid_q && comp_done_q && !store_valid_q) begin
      store_xfer_q <= comp_xfer_q;
    end
  end

  assign xfer_valid = out_valid_q;
  assign xfer = out_xfer_q;
  assign xfer_tag = out_tag_q;
  assign cfg = comp_layer_q;
  assign compute_start = start_q;
  assign layer_finished = store_finished;
  assign job_finished = store_finished && store_last_q;

  // A layer counts as finished in the cycle its store stage empties, so that an error in that
  // cycle names the next layer or entry and not the finished one.
  always_comb begin
    oldest_valid = 1'b1;
    if (store_valid_q && !store_finished) oldest_addr = store_addr_q;
    else if (comp_valid_q) oldest_addr = comp_layer_q.desc_addr;
    else if (load_valid_q) oldest_addr = load_layer_q.desc_addr;
    else begin
      oldest_valid = 1'b0;
      oldest_addr  = '0;
    end
  end

endmodule
