dv/models/kt_sram_1p_model.sv
dv/models/kt_sram_2p_model.sv
dv/models/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
dv/models/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
dv/models/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
