// Request type and code helpers of the scratchpad testbench.
package jnp_spad_tb_pkg;
  import jnp_pkg::*;

  typedef struct {
    bit                       write;
    bit [SPAD_WADDR_W-1:0]    addr;
    bit [SPAD_WORD_W-1:0]     wdata;
    bit [SPAD_WORD_BYTES-1:0] wmask;
    int                       gap;    // idle cycles before the request is offered
  } item_t;

  // word states of the reference model
  typedef enum {
    WORD_CLEAN,
    WORD_FLIP,  // one stored bit flipped
    WORD_BAD  // two bits flipped, or poisoned
  } word_state_e;

  // CODE
  // The code word is {parity, hamming, data}: Hamming bit j is the XOR of the data bits whose
  // column has bit j set, and the parity bit makes the 137 bits even.
  function automatic bit [SPAD_CODE_W-1:0] encode(input bit [SPAD_WORD_W-1:0] data);
    bit [SPAD_CHECK_W-2:0] hamming;
    hamming = '0;
    for (int i = 0; i < SPAD_WORD_W; i++) begin
      if (data[i]) hamming ^= jnp_secded_pkg::SECDED137_COLUMN[i];
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  function automatic bit [SPAD_CODE_W-1:0] poisoned(input bit [SPAD_WORD_W-1:0] data);
    return encode(data) ^ {{SPAD_CHECK_W{1'b1}}, {SPAD_WORD_W{1'b0}}};
  endfunction

  // number of stored bits that differ from the code word of data, 2 meaning two or more
  function automatic int distance(input bit [SPAD_CODE_W-1:0] code,
                                  input bit [SPAD_WORD_W-1:0] data);
    bit [SPAD_CODE_W-1:0] diff;
    diff = code ^ encode(data);
    if (diff == '0) return 0;
    if ($onehot(diff)) return 1;
    return 2;
  endfunction

  function automatic bit [SPAD_WORD_W-1:0] merge(input bit [SPAD_WORD_W-1:0] old,
                                                 input bit [SPAD_WORD_W-1:0] wdata,
                                                 input bit [SPAD_WORD_BYTES-1:0] wmask);
    bit [SPAD_WORD_W-1:0] word;
    word = old;
    for (int k = 0; k < SPAD_WORD_BYTES; k++) begin
      if (wmask[k]) word[8*k+:8] = wdata[8*k+:8];
    end
    return word;
  endfunction

  function automatic bit [SPAD_WORD_W-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // word address with the given bank and row
  function automatic bit [SPAD_WADDR_W-1:0] bank_word(input int bank, input int row);
    bit [SPAD_WADDR_W-1:0] waddr;
    waddr = {SPAD_ROW_W'(row), 4'b0000};
    return waddr | SPAD_WADDR_W'(4'(bank) ^ spad_bank(waddr));
  endfunction

endpackage
