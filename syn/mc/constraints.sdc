# Times in ps, as in the ASAP7 libraries
set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# PORT DELAYS
# Every port but the clock gets a fifth of the period on each side, as the
# slice's pins do, and outputs hold their old value for 20 ps after the edge.
# A layout unit's ports to other units take the maximum delays of its budget
# file instead (CML_PORT_BUDGET). The shared helper sets both.
source [file join [file dirname $::env(SDC_FILE)] .. io_budget.tcl]
cml_io_budget
