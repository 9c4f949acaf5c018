# Times in ps, as in the ASAP7 libraries
set clk_period 2500
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# IO BUDGET
# A fifth of the period on each side of the boundary, a flop's clock to Q at
# the earliest on inputs, and 20 ps of hold at the receiving end of outputs.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock core_clock -max 500 $data_inputs
set_input_delay -clock core_clock -min 50 $data_inputs
set_output_delay -clock core_clock -max 500 [all_outputs]
set_output_delay -clock core_clock -min -20 [all_outputs]
