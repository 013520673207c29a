[gold]
read_slang --top jnp_seq_act @GOLD@/rtl/common/jnp_pkg.sv @GOLD@/rtl/seq/jnp_feed_pkg.sv @GOLD@/rtl/seq/jnp_seq_act.sv
prep -top jnp_seq_act
splitnets -format _ w:tile_y_words w:tile_x_words w:tile_offset w:tile_addr w:plane_row_part w:row_addr w:addr w:plane_odd_part w:odd_row_addr w:odd_word_addr

[gate]
read_slang --top jnp_seq_act @GATE@/rtl/common/jnp_pkg.sv @GATE@/rtl/seq/jnp_feed_pkg.sv @GATE@/rtl/seq/jnp_seq_act.sv
prep -top jnp_seq_act
splitnets -format _ w:tile_y_words w:tile_x_words w:tile_offset w:tile_addr w:plane_row_part w:row_addr w:addr w:plane_odd_part w:odd_row_addr w:odd_word_addr

# ADDRESS HIGH BITS
# Only the low 15 bits of the address chains reach item.addr and odd.addr, so their high bits
# are left unmatched and the proof compares the word addresses alone.
[match *]
gold-nomatch /(tile_[xy]_words|tile_offset|tile_addr|plane_row_part|plane_odd_part|row_addr|addr|odd_row_addr|odd_word_addr)_(1[5-9]|2[0-3])/

[strategy sat]
use sat
depth 2
