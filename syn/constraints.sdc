# ============================================================================
# constraints.sdc
# One 384 MHz clock with I/O budgets
# ============================================================================

# ASAP7 time unit is the picosecond. The flow reads ABC's delay target from
# the first "set clk_period" line of this file, so the name must stay.
set clock_port i_clk
set clk_period 2604

# Maximum budgets as a fraction of the period
set input_delay_max_fraction 0.30
set output_delay_max_fraction 0.30

# Minimum input delay 32 ps: the fastest clock-to-Q of the WC and BC flops,
# DFFHQNx1_ASAP7_75t_R CLK to QN falling at BC, 32.2 ps at the smallest
# transition and load of its table. The register-file outputs are slower.
set input_delay_min 32

# Minimum output delay -50 ps: the 50 ps hold of every register-file and RAM
# macro input. Flop D pins need at most 22.7 ps at BC and 41.5 ps at WC for
# clock transitions up to 80 ps.
set output_delay_min -50

# ============================================================================
# Clock
# ============================================================================

create_clock -name core_clock -period $clk_period [get_ports $clock_port]

# ============================================================================
# Inputs and outputs
# ============================================================================

# Port budgets are taken from the clock at a register's clock pin. Every port
# meets registers of the same balanced clock tree on the other side (in
# glj_top for a unit laid out alone), so a budget against the ideal clock
# would ask the hold repair to pad each input by the whole insertion delay.
# Before the clock tree the pin's latency is zero and the budgets are those
# of the ideal clock.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
if {$reference_pin eq ""} {
  error "constraints.sdc: no register clock pin for the port budgets"
}

set_input_delay -clock core_clock -reference_pin $reference_pin \
  -max [expr {$clk_period * $input_delay_max_fraction}] $data_inputs
set_input_delay -clock core_clock -reference_pin $reference_pin \
  -min $input_delay_min $data_inputs
set_output_delay -clock core_clock -reference_pin $reference_pin \
  -max [expr {$clk_period * $output_delay_max_fraction}] $data_outputs
set_output_delay -clock core_clock -reference_pin $reference_pin \
  -min $output_delay_min $data_outputs
