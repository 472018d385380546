mnm_acqctl_chk.sv
