+incdir+dv/tb
dv/tb/cml_tb_pkg.sv
dv/tb/cml_axi_master_bfm.sv
dv/tb/cml_mem_model.sv
dv/tb/cml_apb_bfm.sv
dv/tb/cml_hint_gen.sv
dv/tb/cml_victim_mon.sv
dv/tb/cml_tb.sv
