# ============================================================================
# jump_arb.sby
# glj_jump_arb safety and progress proofs
# ============================================================================

[tasks]
prove_safety prove
prove_progress prove progress
cover_progress cover progress

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
~progress: read_slang -D FORMAL -D SYNTHESIS -G CHECK_PROGRESS=0 --top glj_jump_arb_formal glj_pkg.sv glj_jump_arb.sv glj_jump_arb_formal.sv
progress: read_slang -D FORMAL -D SYNTHESIS -G CHECK_PROGRESS=1 --top glj_jump_arb_formal glj_pkg.sv glj_jump_arb.sv glj_jump_arb_formal.sv
prep -top glj_jump_arb_formal

[files]
../../rtl/pkg/glj_pkg.sv
../../rtl/top/glj_jump_arb.sv
glj_jump_arb_formal.sv
