dv/tb/cml_tb_pkg.sv
dv/tb/cml_axi_master_bfm.sv
dv/tb/cml_apb_bfm.sv
dv/tb/cml_victim_mon.sv
dv/bank/cml_bank_pkg.sv
dv/bank/cml_ddr5_model.sv
dv/bank/cml_peer_gen.sv
dv/bank/cml_bank_tb.sv
