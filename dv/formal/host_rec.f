mnm_pkg.sv
mnm_host_pkg.sv
mnm_ram_2p_flops.sv
mnm_ram_2p.sv
mnm_sync_fifo.sv
mnm_host_ring_regs.sv
mnm_host_rec_arb.sv
mnm_host_ring.sv
mnm_host_axi.sv
mnm_host_rec_fv.sv
