[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --no-synthesis-define -D CML_LAYOUT_BUILD --blackboxed-module cml_sram_1p --blackboxed-module cml_data_beat_dec cml_pkg.sv cml_fifo.sv cml_sram_1p.sv cml_secded_dec.sv cml_data_beat_dec.sv cml_wbq.sv cml_wbq_formal.sv --top cml_wbq_formal
hierarchy -top cml_wbq_formal
cutpoint -blackbox
chformal -assert2assume */*.a_count_range */*.a_pointers */*.a_data_order */*.a_follow_kept */*.a_follow_one
prep -top cml_wbq_formal
memory_map

[files]
../../rtl/cml_pkg.sv
../../rtl/cml_fifo.sv
../../rtl/cml_sram_1p.sv
../../rtl/cml_secded_dec.sv
../../rtl/cml_data_beat_dec.sv
../../rtl/cml_wbq.sv
cml_wbq_formal.sv
