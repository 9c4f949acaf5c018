[tasks]
prove_depth1 prove depth1
prove_depth3 prove depth3
prove_depth4 prove depth4
prove_depth8 prove depth8
cover_depth3 cover depth3
cover_depth4 cover depth4

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth1: read_slang --no-synthesis-define cml_fifo.sv cml_fifo_formal.sv --top cml_fifo_formal -G DEPTH=1
depth3: read_slang --no-synthesis-define cml_fifo.sv cml_fifo_formal.sv --top cml_fifo_formal -G DEPTH=3
depth4: read_slang --no-synthesis-define cml_fifo.sv cml_fifo_formal.sv --top cml_fifo_formal -G DEPTH=4
depth8: read_slang --no-synthesis-define cml_fifo.sv cml_fifo_formal.sv --top cml_fifo_formal -G DEPTH=8
prep -top cml_fifo_formal

[files]
../../rtl/cml_fifo.sv
cml_fifo_formal.sv
