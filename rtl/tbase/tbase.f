mnm_tbase_epoch.sv
mnm_tbase_count.sv
mnm_tbase_record.sv
mnm_tbase_pps.sv
mnm_tbase_tmark.sv
mnm_tbase.sv
