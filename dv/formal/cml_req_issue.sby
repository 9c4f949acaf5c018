[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D CML_LAYOUT_BUILD cml_pkg.sv cml_req_issue.sv cml_req_issue_formal.sv --top cml_req_issue_formal
prep -top cml_req_issue_formal

[files]
../../rtl/cml_pkg.sv
../../rtl/cml_req_issue.sv
cml_req_issue_formal.sv
