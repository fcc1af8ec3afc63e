# ============================================================================
# test.mk
# glj_agc unit tests
# ============================================================================

TESTS += agc_level agc_random agc_backpressure agc_loop agc_same_channel

agc_level_TOP := tb_agc_level
agc_level_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc_level.sv

agc_random_TOP := tb_agc
agc_random_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_random_ARGS := +mode=random +trials=10

agc_backpressure_TOP := tb_agc
agc_backpressure_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_backpressure_ARGS := +mode=backpressure +trials=6

agc_loop_TOP := tb_agc
agc_loop_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_loop_ARGS := +mode=loop +trials=4

agc_same_channel_TOP := tb_agc
agc_same_channel_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_same_channel_ARGS := +mode=same_channel +trials=6
