+define+SYNTHESIS
rtl/cml_sram_1p.sv
syn/fakeram_models.sv
dv/unit/cml_sram_tb.sv
