mnm_fe_chk.sv
