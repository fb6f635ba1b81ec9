dv/models/kt_sram_1p_model.sv
dv/models/kt_sram_2p_model.sv
dv/models/kt_sram_macros.sv
