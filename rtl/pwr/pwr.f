mnm_pwr_domain.sv
mnm_pwr_aon.sv
mnm_pwr_cal.sv
mnm_pwr_elapsed.sv
mnm_pwr_sleep.sv
mnm_pwr.sv
