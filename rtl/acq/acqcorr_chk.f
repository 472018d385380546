mnm_acqcorr_chk.sv
