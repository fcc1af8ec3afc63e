# ============================================================================
# test.mk
# glj_nco unit tests
# ============================================================================

TESTS += nco_phase nco_sfdr

nco_phase_TOP := tb_nco
nco_phase_FILES := dv/unit/nco/files.f dv/unit/nco/tb_nco.sv

nco_sfdr_TOP := tb_nco_sfdr
nco_sfdr_FILES := dv/unit/nco/files.f dv/unit/nco/tb_nco_sfdr.sv
