# =============================================================================
# hdo_comb_top.sdc : combining buffer clock and port constraints at 600 MHz
# =============================================================================

# Times in ps, the unit of the ASAP7 cell libraries
set clock_period 1667
set io_max_delay [expr {0.2 * $clock_period}]
set io_min_delay 20

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]

# Setup margin for clock skew and jitter, about 5 % of the period
set_clock_uncertainty -setup 83 [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $io_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# rst_n is asynchronous and reaches only the clear pins and the first flops of
# the two reset synchronizer chains, so it has no timed path to clk.
set_input_delay -max $io_max_delay -clock clk [get_ports rst_n]
set_input_delay -min $io_min_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
