[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D CML_LAYOUT_BUILD cml_pkg.sv cml_fifo.sv cml_csr_maint.sv cml_csr_maint_formal.sv --top cml_csr_maint_formal
chformal -assert2assume */*.a_count_range */*.a_pointers */*.a_data_order */*.a_follow_kept */*.a_follow_one
prep -top cml_csr_maint_formal
memory_map

[files]
../../rtl/cml_pkg.sv
../../rtl/cml_fifo.sv
../../rtl/cml_csr_maint.sv
cml_csr_maint_formal.sv
