set clk_period 15.625
set input_delay [expr {0.3 * $clk_period}]
set output_delay [expr {0.3 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# neighbour budgets
# Ports are assumed to be driven and sampled by flops in the neighbouring block, which
# keeps 30% of the cycle for its clock-to-output or setup plus the wire to this block.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay $input_delay -clock clk $data_inputs
set_output_delay $output_delay -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# rst_ni is asserted asynchronously and released by mtm_reset_sync, so it has no
# timing relation to clk at this port.
set_false_path -from [get_ports rst_ni]
