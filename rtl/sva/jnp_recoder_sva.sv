// Checkers of the recoder: handshakes and the recoding invariant.
module jnp_recoder_sva
  import jnp_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic                          in_ready,
    input logic        [SPAD_WORD_W-1:0] in_data,
    input prec_e                         in_prec,
    input word_meta_t                    in_meta,
    input logic                          out_valid,
    input logic                          out_ready,
    input slice_word_t                   out_word,
    input word_meta_t                    out_meta
);

  // HANDSHAKES
  jnp_handshake_sva #(
      .WIDTH(SPAD_WORD_W + $bits(prec_e) + $bits(word_meta_t))
  ) u_in_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .valid(in_valid),
      .ready(in_ready),
      .data ({in_data, in_prec, in_meta})
  );

  jnp_handshake_sva #(
      .WIDTH($bits(slice_word_t) + $bits(word_meta_t))
  ) u_out_sva (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .valid(out_valid),
      .ready(out_ready),
      .data ({out_word, out_meta})
  );

  // WORDS IN FLIGHT
  typedef struct {
    logic [SPAD_WORD_W-1:0] data;
    prec_e                  prec;
    word_meta_t             meta;
  } entry_t;

  entry_t pending[$];

  function automatic int mod3(input longint value);
    return int'(((value % 3) + 3) % 3);
  endfunction

  // INVARIANT
  // The slices of every element, weighted by 16^i, sum to the element, and the maps,
  // residues and magnitude sum agree with them.
  task automatic check(input entry_t item);
    int     b;
    int     k;
    longint magnitude;
    b = item.prec == PREC_INT4 ? 4 : item.prec == PREC_INT8 ? 8 : 16;
    k = b / 4;
    magnitude = 0;
    out_meta_a :
    assert (out_meta == item.meta && out_word.prec == item.prec)
    else begin
      jnp_sva_pkg::failures++;
      $error("recoder changed the word meta or precision");
    end
    for (int e = 0; e < LANES; e++) begin
      longint element;
      longint rebuilt;
      element = 0;
      rebuilt = 0;
      if (e < 128 / b) begin
        for (int i = 0; i < b; i++) element[i] = item.data[e*b+i];
        if (element[b-1]) element -= longint'(1) << b;
        magnitude += element < 0 ? -element : element;
        for (int i = 0; i < k; i++) begin
          int s;
          int digit;
          s = e * k + i;
          digit = int'($signed(out_word.slices[s]));
          rebuilt += longint'(digit) <<< (4 * i);
          slice_range_a :
          assert (digit >= -8 && digit <= 8)
          else begin
            jnp_sva_pkg::failures++;
            $error("slice %0d is %0d, outside -8 to 8", s, digit);
          end
          zero_map_a :
          assert (out_word.zero_map[s] == (digit == 0))
          else begin
            jnp_sva_pkg::failures++;
            $error("zero map bit %0d is %b for slice %0d", s, out_word.zero_map[s], digit);
          end
          slice_res_a :
          assert (int'(out_word.slice_res[s]) == mod3(longint'(digit)))
          else begin
            jnp_sva_pkg::failures++;
            $error("slice residue %0d is %0d for slice %0d", s, out_word.slice_res[s], digit);
          end
        end
        slices_sum_a :
        assert (rebuilt == element)
        else begin
          jnp_sva_pkg::failures++;
          $error("slices of element %0d sum to %0d, not %0d", e, rebuilt, element);
        end
      end
      elem_res_a :
      assert (int'(out_word.elem_res[e]) == mod3(element))
      else begin
        jnp_sva_pkg::failures++;
        $error("element %0d residue is %0d for %0d", e, out_word.elem_res[e], element);
      end
    end
    mag_sum_a :
    assert (longint'(out_word.mag_sum) == magnitude)
    else begin
      jnp_sva_pkg::failures++;
      $error("magnitude sum is %0d, not %0d", out_word.mag_sum, magnitude);
    end
  endtask

  // verilator lint_off BLKSEQ
  // The scoreboard moves its queue and the shared failure count in the same step. It starts at
  // the first reset edge of the unit, because the unit's reset comes from a stage flop that can
  // power up high for the first edge.
  bit reset_seen;  // 2-state, so it starts at 0

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      reset_seen = 1'b1;
    end else if (reset_seen) begin
      if (out_valid && out_ready) begin
        output_expected_a :
        assert (pending.size() != 0)
        else begin
          jnp_sva_pkg::failures++;
          $error("recoder produced a word it was not given");
        end
        if (pending.size() != 0) check(pending.pop_front());
      end
      if (in_valid && in_ready)
        pending.push_back('{data: in_data, prec: in_prec, meta: in_meta});
    end
  end
  // verilator lint_on BLKSEQ

endmodule

bind jnp_recoder jnp_recoder_sva u_recoder_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in.valid),
    .in_ready (in.ready),
    .in_data  (in.data),
    .in_prec  (in.prec),
    .in_meta  (in.meta),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_word (out.word),
    .out_meta (out.meta)
);
