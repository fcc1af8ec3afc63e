# ============================================================================
# chan_state.tcl
# Elaborated flops and arrays for the channel state check
# ============================================================================
#
# Environment: CHAN_FLIST, CHAN_TOP, CHAN_PARAMS (NAME=VALUE list) and
# CHAN_OUT (RTLIL file of the storage cells).

yosys -import

set top $::env(CHAN_TOP)

# ============================================================================
# Read
# ============================================================================

set slang_args [list -D SYNTHESIS --top $top -f $::env(CHAN_FLIST)]
foreach param $::env(CHAN_PARAMS) {
  lappend slang_args -G $param
}

read_slang {*}$slang_args
hierarchy -check -top $top
yosys proc
flatten

# Read and write ports are gathered into one cell per array. No memory_dff,
# because it would fold read registers into the array.
memory_collect

# ============================================================================
# Storage cells
# ============================================================================

# The wires on the Q ports come along, so the reader knows their widths.
select -set storage t:*dff* t:\$ff t:*dlatch* t:\$mem_v2
select @storage @storage %co:+\[Q\]
write_rtlil -selected $::env(CHAN_OUT)
