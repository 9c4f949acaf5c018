+define+CML_LAYOUT_BUILD
+incdir+dv/sys
-y rtl
+libext+.sv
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
rtl/cml_mc_pkg.sv
rtl/cml_mc.sv
dv/tb/cml_tb_pkg.sv
dv/mc/cml_mc_tb_pkg.sv
dv/sys/cml_sys_pkg.sv
dv/tb/cml_axi_master_bfm.sv
dv/tb/cml_apb_bfm.sv
dv/tb/cml_hint_gen.sv
dv/tb/cml_victim_mon.sv
dv/mc/cml_mc_apb_master.sv
dv/mc/cml_mc_ddr5_model.sv
dv/sys/cml_sys_master_mon.sv
dv/sys/cml_sys_split.sv
dv/sys/cml_sys_tb.sv
