mnm_sync2.sv
mnm_rst_sync.sv
mnm_async_fifo.sv
mnm_async_fifo_fv.sv
