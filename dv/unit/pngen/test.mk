# ============================================================================
# test.mk
# Unit tests of glj_pngen and glj_jump
# ============================================================================

TESTS += pngen jump

pngen_TOP := tb_pngen
pngen_FILES := dv/unit/pngen/files.f dv/unit/pngen/tb_pngen.sv

jump_TOP := tb_jump
jump_FILES := dv/unit/pngen/files.f dv/unit/pngen/tb_jump.sv
