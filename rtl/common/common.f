mnm_sync2.sv
mnm_rst_sync.sv
mnm_clk_gate.sv
mnm_iso_clamp.sv
mnm_ram_1p_flops.sv
mnm_ram_1p.sv
mnm_ram_2p_flops.sv
mnm_ram_2p.sv
mnm_sync_fifo.sv
mnm_async_fifo.sv
sim/mnm_sram_model.sv
sim/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
sim/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
sim/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
sim/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
sim/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
