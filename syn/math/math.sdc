create_clock -name clk -period 2500 [get_ports clk_i]

# inputs come from flops, about one clock-to-output delay; outputs are flops
set_input_delay 100 -clock clk [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_output_delay 0 -clock clk [all_outputs]

# the reset is not buffered before placement
set_false_path -from [get_ports rst_ni]
