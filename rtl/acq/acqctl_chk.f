mnm_acqctl_chk.sv
mnm_acqctl_queue_chk.sv
mnm_acqctl_intake_chk.sv
