mnm_loop_chk.sv
