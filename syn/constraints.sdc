# Times in ps, as in the ASAP7 libraries
set clk_period 2500
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# IO CLOCKS
# In the unit-by-unit layout the port delays stand for flops of the
# neighbouring units, which hang on the same clock tree as this unit's flops.
# make pnr therefore times inputs and outputs against two virtual clocks whose
# source latency the flow sets after clock tree synthesis to this unit's own
# clock insertion delay (syn/io_latency.tcl), as a top level that balances its
# tree to each unit would see them. Before that they are ideal, like
# core_clock. A single source latency cannot follow each corner, so both are
# set on the safe side: inputs launch at the earliest corner's insertion for
# hold and the latest for setup, and outputs are captured the other way round.
# make synth and make netlist time the ports against core_clock itself.
if {[info exists ::env(CML_IO_CLOCKS)] && $::env(CML_IO_CLOCKS)} {
  create_clock -name io_in_clock -period $clk_period
  create_clock -name io_out_clock -period $clk_period
  set in_clock io_in_clock
  set out_clock io_out_clock
} else {
  set in_clock core_clock
  set out_clock core_clock
}

# IO BUDGET
# A fifth of the period on each side of the boundary, a flop's clock to Q at
# the earliest on inputs, and 20 ps of hold at the receiving end of outputs.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock $in_clock -max 500 $data_inputs
set_input_delay -clock $in_clock -min 50 $data_inputs
set_output_delay -clock $out_clock -max 500 [all_outputs]
set_output_delay -clock $out_clock -min -20 [all_outputs]
