# ============================================================================
# test.mk
# Unit tests of glj_track
# ============================================================================

TESTS += track track_macros

track_TOP := tb_track
track_FILES := dv/unit/track/files.f dv/unit/track/tb_track.sv

track_macros_TOP := tb_track
track_macros_FILES := dv/unit/track/files.f rtl/macros/macros.f dv/unit/track/tb_track.sv
track_macros_FLAGS := -DGLJ_MACROS
