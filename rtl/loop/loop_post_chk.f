mnm_loop_post_chk.sv
mnm_loop_post_sync_chk.sv
