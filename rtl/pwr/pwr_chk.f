mnm_pwr_chk.sv
mnm_pwr_duty_chk.sv
