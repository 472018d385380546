mnm_acqcorr_pkg.sv
mnm_acqcorr_lane.sv
mnm_acqcorr_code.sv
mnm_acqcorr_drain.sv
mnm_acqcorr.sv
