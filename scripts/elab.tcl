# ============================================================================
# elab.tcl
# Yosys structural checks of the elaborated design
# ============================================================================
#
# Environment: ELAB_FLIST, ELAB_TOP, ELAB_PARAMS (NAME=VALUE list) and
# ELAB_MACROS (1 maps large RAMs to the ASAP7 macros as black boxes).

yosys -import

set flow_home /opt/orfs/flow
if { [info exists ::env(FLOW_HOME)] } {
  set flow_home $::env(FLOW_HOME)
}
set macro_lib_dir $flow_home/platforms/asap7/lib/NLDM
set macros {fakeregfile_32x46 fakeregfile_128x64 fakeram7_2048x39}
set top $::env(ELAB_TOP)

# ============================================================================
# Read
# ============================================================================

set slang_args [list -D SYNTHESIS --top $top -f $::env(ELAB_FLIST)]
foreach param $::env(ELAB_PARAMS) {
  lappend slang_args -G $param
}

if { $::env(ELAB_MACROS) } {
  foreach macro $macros {
    read_liberty -lib $macro_lib_dir/$macro.lib
    lappend slang_args --blackboxed-module $macro
  }
  lappend slang_args -D GLJ_MACROS
}

read_slang {*}$slang_args
hierarchy -check -top $top
yosys proc

# ============================================================================
# Checks
# ============================================================================

# Multiply driven nets and logic loops, per module and across the flattened
# hierarchy
check -assert
flatten
check -assert

# The slang frontend ties an undriven variable to x through a buffer, which
# check does not report, so such buffers are searched for here.
set rtlil_file [file join /tmp "glj_elab_[pid].il"]
write_rtlil $rtlil_file
set channel [open $rtlil_file r]
set undriven {}
set in_buffer 0
set x_input 0
while { [gets $channel line] >= 0 } {
  set line [string trim $line]
  if { [string match {cell $buf *} $line] } {
    set in_buffer 1
    set x_input 0
  } elseif { $in_buffer && [regexp {^connect \\A .*'[01xz]*x} $line] } {
    set x_input 1
  } elseif { $in_buffer && [regexp {^connect \\Y (.*)$} $line -> target] } {
    if { $x_input } {
      lappend undriven $target
    }
  } elseif { $line eq "end" } {
    set in_buffer 0
  }
}
close $channel
file delete $rtlil_file
if { [llength $undriven] } {
  error "undriven or x-driven nets: [join $undriven {, }]"
}

# Latches
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# The flow drops initial values without a warning.
select -assert-none a:init

# Writable arrays over the flop limit must be mapped to macros. ROMs become
# logic and are only counted.
set flop_max_bits 4096
memory -nomap
set oversized {}
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if { $path eq "" } {
    continue
  }
  set slash [string first / $path]
  set module [string range $path 0 [expr { $slash - 1 }]]
  set cell [string range $path [expr { $slash + 1 }] end]
  set bits [expr { [rtlil::get_param -uint $module $cell SIZE] * [rtlil::get_param -uint $module $cell WIDTH] }]
  set write_ports [rtlil::get_param -uint $module $cell WR_PORTS]
  set source [rtlil::get_attr -string $module $cell src]
  if { $bits > $flop_max_bits } {
    if { $write_ports == 0 } {
      log "ROM of $bits bits at $source"
    } elseif { $::env(ELAB_MACROS) } {
      lappend oversized "$bits bits at $source"
    }
  }
}
if { [llength $oversized] } {
  error "writable arrays over $flop_max_bits bits outside the RAM wrappers: [join $oversized {, }]"
}

stat
