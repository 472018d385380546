mnm_loop_post.sv
