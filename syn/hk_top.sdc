# ============================================================================
# hk_top.sdc  Timing constraints, times in picoseconds
# ============================================================================

# ---- Clock -----------------------------------------------------------------------
# 425 MHz
create_clock -name clk -period 2353 [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# ---- Ports -------------------------------------------------------------------------
# Every port is registered at the block edge on one side or the other; the
# budgets leave the mesh and the AXI fabric 40 percent of the cycle.
set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay  -max 940 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 940 -clock clk [all_outputs]
set_output_delay -min 50  -clock clk [all_outputs]

# The reset is unbuffered before placement; it is timed after the clock tree.
set_input_delay  -max 600 -clock clk [get_ports rst_n]
set_input_delay  -min 50  -clock clk [get_ports rst_n]

set_load 2.0 [all_outputs]
