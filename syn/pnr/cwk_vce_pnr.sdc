# ============================================================================
# cwk_vce_pnr.sdc : layout constraints, 575 MHz core clock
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
set reset_max_delay  [expr {round($clk_period * $io_max_share)}]
set reset_min_delay  0
set port_driver      BUFx2_ASAP7_75t_R
set port_driver_pin  Y
set port_load        4.0

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Each unit port is budgeted as if a register of a neighbouring unit, the SoC
# or an SRAM macro sat behind it. Each side gets 40 % of the period and holds
# its value for at least 5 % after the edge. A path that runs through two units
# without a register is timed here only in parts, and whole only by the
# synthesis of the full block.
set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

set_input_delay  -clock clk -max $io_max_delay $data_inputs
set_input_delay  -clock clk -min $io_min_delay $data_inputs
set_output_delay -clock clk -max $io_max_delay $data_outputs
set_output_delay -clock clk -min $io_min_delay $data_outputs

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# Inside the block rst_n of a unit is the output of the reset synchronizer, a
# register on clk, through the top-level part of the reset tree. Its release
# is timed like a data input, with recovery and removal checked at every
# asynchronous pin, so no exception is needed. The synthesis of the block
# holds the latest release to the same 40 % at every asynchronous pin. The
# earliest is taken at the clock edge itself, as no run times the top-level
# part for hold and a register's output never changes before its edge.
set_input_delay  -clock clk -max $reset_max_delay [get_ports rst_n]
set_input_delay  -clock clk -min $reset_min_delay [get_ports rst_n]

# ----------------------------------------------------------------------------
# Port drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell $port_driver -pin $port_driver_pin \
  [delete_from_list [all_inputs] [get_ports clk]]
set_load $port_load $data_outputs
