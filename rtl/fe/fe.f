mnm_fe_blank.sv
mnm_fe_agc.sv
mnm_fe_decim.sv
mnm_fe.sv
