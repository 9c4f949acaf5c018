[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D CML_LAYOUT_BUILD cml_pkg.sv cml_fifo.sv cml_skid.sv cml_mshr.sv cml_mshr_formal.sv --top cml_mshr_formal
chformal -assert2assume */*.a_count_range */*.a_pointers */*.a_data_order */*.a_follow_kept */*.a_follow_one
chformal -assert2assume */u_dut.u_fill_buffer.*
prep -top cml_mshr_formal
memory_map

[files]
../../rtl/cml_pkg.sv
../../rtl/cml_fifo.sv
../../rtl/cml_skid.sv
../../rtl/cml_mshr.sv
cml_mshr_formal.sv
