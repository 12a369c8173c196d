common/macros/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
common/macros/RM_IHPSG13_2P_64x32_c2.sv
common/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
