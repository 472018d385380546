mnm_pkg.sv
mnm_sync2.sv
mnm_rst_sync.sv
mnm_async_fifo.sv
mnm_fe_blank.sv
mnm_fe_agc.sv
mnm_fe_decim.sv
mnm_fe.sv
mnm_fe_fv.sv
