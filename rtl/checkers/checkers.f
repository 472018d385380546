mnm_chk_handshake.sv
mnm_chk_fifo.sv
mnm_chk_ram.sv
mnm_chk_apb_slave.sv
mnm_chk_axi_wr_master.sv
mnm_chk_common_bind.sv
