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

# Longer same-channel run whose stalls reach the word forwarding on the
# arbiter's choice
TESTS += agc_word_forward

agc_word_forward_TOP := tb_agc
agc_word_forward_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_word_forward_ARGS := +mode=same_channel +trials=12
agc_word_forward_SEED := 2

# Register file tiles in place of the behavioural tables
AGC_MACRO_FLAGS := -DGLJ_MACROS

TESTS += agc_random_macros agc_same_channel_macros

agc_random_macros_TOP := tb_agc
agc_random_macros_FILES := dv/unit/agc/files.f rtl/macros/macros.f dv/unit/agc/tb_agc.sv
agc_random_macros_FLAGS := $(AGC_MACRO_FLAGS)
agc_random_macros_ARGS := +mode=random +trials=10

agc_same_channel_macros_TOP := tb_agc
agc_same_channel_macros_FILES := dv/unit/agc/files.f rtl/macros/macros.f dv/unit/agc/tb_agc.sv
agc_same_channel_macros_FLAGS := $(AGC_MACRO_FLAGS)
agc_same_channel_macros_ARGS := +mode=same_channel +trials=6

# Directed round-robin order after stalls
TESTS += agc_order

agc_order_TOP := tb_agc
agc_order_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_order_ARGS := +mode=order

# Directed J clamp: sticky flag, saturation event and clear on a new run
TESTS += agc_integrator

agc_integrator_TOP := tb_agc
agc_integrator_FILES := dv/unit/agc/files.f dv/unit/agc/tb_agc.sv
agc_integrator_ARGS := +mode=integrator
