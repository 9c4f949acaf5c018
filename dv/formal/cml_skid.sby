[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --no-synthesis-define cml_skid.sv cml_skid_formal.sv --top cml_skid_formal
prep -top cml_skid_formal

[files]
../../rtl/cml_skid.sv
cml_skid_formal.sv
