mnm_host_pkg.sv
mnm_host_cfg.sv
mnm_host_ring_regs.sv
mnm_host_loop_regs.sv
mnm_host_regs.sv
mnm_host_rec_arb.sv
mnm_host_ring.sv
mnm_host_axi.sv
mnm_host_irq.sv
mnm_host.sv
