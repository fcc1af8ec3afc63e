# ============================================================================
# head.sby
# glj_head start and index proofs
# ============================================================================

[tasks]
prove_ch2 prove ch2
prove_ch4 prove ch4
cover_ch2 cover ch2

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
ch2: read_slang -D FORMAL -D SYNTHESIS -G NUM_CHANNELS=2 --top glj_head_formal glj_pkg.sv glj_ram_1r1w.sv glj_head.sv glj_head_formal.sv
ch4: read_slang -D FORMAL -D SYNTHESIS -G NUM_CHANNELS=4 --top glj_head_formal glj_pkg.sv glj_ram_1r1w.sv glj_head.sv glj_head_formal.sv
prep -top glj_head_formal

[files]
../../rtl/pkg/glj_pkg.sv
../../rtl/common/glj_ram_1r1w.sv
../../rtl/head/glj_head.sv
glj_head_formal.sv
