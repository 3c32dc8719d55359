# ============================================================================
# cwk_pcd.sdc : precoder timing constraints, 575 MHz core clock
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in picoseconds and loads in femtofarads, the library units.
set clk_period       1739
set io_max_share     0.40
set io_min_share     0.05
set io_max_delay     [expr {round($clk_period * $io_max_share)}]
set io_min_delay     [expr {round($clk_period * $io_min_share)}]
set port_driver      BUFx2_ASAP7_75t_R
set port_driver_pin  Y
set port_load        4.0

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The data, coefficient and APB ports meet registers of the SoC, and the RAM
# ports meet the two SRAM macros. Each side is given 40 % of the period for
# its own logic and wires and holds a value for at least 5 % after the edge.
set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay  -clock clk -max $io_max_delay $data_inputs
set_input_delay  -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay $data_outputs
set_output_delay -clock clk -min $io_min_delay $data_outputs

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell $port_driver -pin $port_driver_pin $data_inputs
set_load $port_load $data_outputs

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n is asynchronous to clk and reaches only the reset synchronizer, whose
# stages resolve it, so no path from the port is timed.
set_false_path -from [get_ports rst_n]

# Each unit layout takes its rst_n as arriving up to 40 % of the period after
# the edge. The synchronized reset is held to that budget at every
# asynchronous pin, through the reset tree that synthesis estimates, so the
# layouts' assumption holds for the whole block. Removal is left to the unit
# layouts, as synthesis times no hold checks.
set reset_budget [expr {round($clk_period * $io_max_share)}]
set_max_delay $reset_budget -to [all_registers -async_pins]
