mnm_pwr_chk.sv
