# ----------------------------------------------------------------------------
# constraints.sdc : timing constraints of every build, 333 MHz
# ----------------------------------------------------------------------------

current_design $::env(DESIGN_NAME)

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clk_period 3000

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Logic outside the block may use 30 % of the period on each side. The
# minimum delays stand for one flop and a short wire in the neighbour. A
# layout piece gets the same budgets on the unit ports that its wrapper
# brings out, so a path that crosses a piece, such as a code-table lookup,
# keeps 40 % of the period inside it.

set io_max_delay [expr {0.30 * $clk_period}]
set io_min_delay 40

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The flops on the far side of a port hang on the same clock tree as the
# build's own sinks. The port delays are therefore counted from the clock at
# one of the build's register clock pins (the first by name), so that they
# follow the insertion delay once the tree is built. Counted from the clock
# port instead, every input would have to beat a macro clock pin a whole tree
# later by the hold time.
set clock_pin_names {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pin_names [get_full_name $pin]
}
if { [llength $clock_pin_names] == 0 } {
  error "constraints.sdc: no register clock pin in $::env(DESIGN_NAME)"
}
set reference_pin [get_pins [lindex [lsort $clock_pin_names] 0]]

# rst_n is sampled like any other data input, because every reset in the
# block is synchronous.
set_input_delay  -clock clk -reference_pin $reference_pin -max $io_max_delay $data_inputs
set_input_delay  -clock clk -reference_pin $reference_pin -min $io_min_delay $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $io_max_delay $data_outputs
set_output_delay -clock clk -reference_pin $reference_pin -min $io_min_delay $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs
