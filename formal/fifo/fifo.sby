# ============================================================================
# fifo.sby
# glj_fifo proofs, flop and RAM storage
# ============================================================================

[tasks]
prove_depth4 prove depth4
prove_depth5 prove depth5
prove_ram_depth4 prove ram4
prove_ram_depth5 prove ram5
cover_depth5 cover depth5
cover_ram_depth5 cover ram5

[options]
prove: mode prove
cover: mode cover
cover: depth 14

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 --top glj_fifo_formal glj_ram_1r1w.sv glj_fifo.sv glj_fifo_formal.sv
depth5: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=5 --top glj_fifo_formal glj_ram_1r1w.sv glj_fifo.sv glj_fifo_formal.sv
ram4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 -G WIDTH=1025 -G CHECK_WIDTH=8 --top glj_fifo_formal glj_ram_1r1w.sv glj_fifo.sv glj_fifo_formal.sv
ram5: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=5 -G WIDTH=820 -G CHECK_WIDTH=8 --top glj_fifo_formal glj_ram_1r1w.sv glj_fifo.sv glj_fifo_formal.sv
prep -top glj_fifo_formal
memory_map
opt_clean

[files]
../../rtl/common/glj_ram_1r1w.sv
../../rtl/common/glj_fifo.sv
glj_fifo_formal.sv
