# ============================================================================
# m03_rows49_width25.eqy
# Mutant m03, glj_jump XOR tree, 49 x 25 bits
# ============================================================================

# The mutated loop indexes one node past each level, which slang reports as
# an error unless index-oob is a warning.
[gold]
read_slang -D SYNTHESIS -Wno-index-oob -G ROWS=49 -G WIDTH=25 --top glj_xor_tree gold/rtl/pngen/glj_xor_tree.sv
prep -top glj_xor_tree

[gate]
read_slang -D SYNTHESIS -Wno-index-oob -G ROWS=49 -G WIDTH=25 --top glj_xor_tree gate/rtl/pngen/glj_xor_tree.sv
prep -top glj_xor_tree

# Only the ports are matched, so the tree is one partition instead of one per
# node and bit.
[match *]
nodefault
gold-match i_rows
gold-match o_sum

[strategy sat]
use sat
depth 5
