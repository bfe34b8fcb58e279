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

# rst_n is sampled like any other data input, because every reset in the
# block is synchronous.
set_input_delay  -clock clk -max $io_max_delay $data_inputs
set_input_delay  -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay $data_outputs
set_output_delay -clock clk -min $io_min_delay $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 $data_outputs
