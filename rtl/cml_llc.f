rtl/cml_pkg.sv
rtl/cml_sram_1p.sv
rtl/cml_secded_enc.sv
rtl/cml_secded_dec.sv
rtl/cml_fifo.sv
rtl/cml_skid.sv
rtl/cml_bank_hash.sv
rtl/cml_repl_search.sv
rtl/cml_repl.sv
rtl/cml_blp_sweep.sv
rtl/cml_blp.sv
rtl/cml_req_wdb.sv
rtl/cml_req_issue.sv
rtl/cml_req_in.sv
rtl/cml_tag_lanes.sv
rtl/cml_tag_pipe.sv
rtl/cml_mshr.sv
rtl/cml_data_beat_enc.sv
rtl/cml_data_beat_dec.sv
rtl/cml_data_opq.sv
rtl/cml_data_early.sv
rtl/cml_data.sv
rtl/cml_wbq.sv
rtl/cml_csr_maint.sv
rtl/cml_csr_bank.sv
rtl/cml_csr.sv
rtl/cml_llc.sv
