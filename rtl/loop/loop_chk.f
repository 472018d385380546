mnm_loop_chk.sv
mnm_loop_filter_chk.sv
mnm_loop_status_chk.sv
