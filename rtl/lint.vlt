`verilator_config

// The AXI encodings are kept complete although the slice never issues these.
lint_off -rule UNUSEDPARAM -file "*cml_pkg.sv" -match "*'BURST_FIXED'*"
lint_off -rule UNUSEDPARAM -file "*cml_pkg.sv" -match "*'RESP_EXOKAY'*"
lint_off -rule UNUSEDPARAM -file "*cml_pkg.sv" -match "*'RESP_DECERR'*"

// line_set reads only the set field of its line address argument.
lint_off -rule UNUSEDSIGNAL -file "*cml_pkg.sv" -match "*'line'*"

// The tag field loops compare against INDEX_POS, which is 0 for the default
// index position and nonzero when the home nodes move the index up.
lint_off -rule UNSIGNED -file "*cml_pkg.sv" -match "Comparison is constant due to unsigned*"

// The controller's AXI encodings are kept complete although no supported burst is FIXED.
lint_off -rule UNUSEDPARAM -file "*cml_mc_pkg.sv" -match "*'MC_BURST_FIXED'*"

// bank_group reads only the group field of its bank argument.
lint_off -rule UNUSEDSIGNAL -file "*cml_mc_pkg.sv" -match "*'bank'*"

// The occupancy check of a_count_range is constant at a depth of one below a power of two,
// where the count cannot exceed the depth.
lint_off -rule CMPCONST -file "*cml_fifo.sv" -lines 100
