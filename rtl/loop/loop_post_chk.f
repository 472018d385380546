mnm_loop_post_chk.sv
