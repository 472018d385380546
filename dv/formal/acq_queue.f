mnm_pkg.sv
mnm_acqctl_pkg.sv
mnm_sync_fifo.sv
mnm_acqctl_peak.sv
mnm_acqctl_pass.sv
mnm_acqctl_step.sv
mnm_acqctl_intake.sv
mnm_acqctl.sv
mnm_acq_queue_fv.sv
