mnm_tbase_chk.sv
