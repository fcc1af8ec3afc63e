# ============================================================================
# constraints.sdc
# One 384 MHz clock with I/O budgets
# ============================================================================

# ASAP7 time unit is the picosecond. The flow reads ABC's delay target from
# the first "set clk_period" line of this file, so the name must stay.
set clock_port i_clk
set clk_period 2604

# External budgets as a fraction of the period
set input_delay_max_fraction 0.30
set input_delay_min_fraction 0.05
set output_delay_max_fraction 0.30
set output_delay_min_fraction 0.05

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
# would ask the hold repair to pad each input by the whole insertion delay. Before the clock tree the pin's latency
# is zero and the budgets are those of the ideal clock.
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
if {$reference_pin eq ""} {
  error "constraints.sdc: no register clock pin for the port budgets"
}

set_input_delay -clock core_clock -reference_pin $reference_pin \
  -max [expr {$clk_period * $input_delay_max_fraction}] $data_inputs
set_input_delay -clock core_clock -reference_pin $reference_pin \
  -min [expr {$clk_period * $input_delay_min_fraction}] $data_inputs
set_output_delay -clock core_clock -reference_pin $reference_pin \
  -max [expr {$clk_period * $output_delay_max_fraction}] $data_outputs
set_output_delay -clock core_clock -reference_pin $reference_pin \
  -min [expr {$clk_period * $output_delay_min_fraction}] $data_outputs
