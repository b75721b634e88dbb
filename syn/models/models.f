syn/models/gd_model_sram_sp.sv
syn/models/gd_model_regfile.sv
syn/models/gd_model_macros.sv
