[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D CML_LAYOUT_BUILD --blackboxed-module cml_req_wdb cml_pkg.sv cml_fifo.sv cml_req_wdb.sv cml_req_issue.sv cml_req_in.sv cml_req_in_formal.sv --top cml_req_in_formal
hierarchy -top cml_req_in_formal
cutpoint -blackbox
prep -top cml_req_in_formal
memory_map

[files]
../../rtl/cml_pkg.sv
../../rtl/cml_fifo.sv
../../rtl/cml_req_wdb.sv
../../rtl/cml_req_issue.sv
../../rtl/cml_req_in.sv
cml_req_in_formal.sv
