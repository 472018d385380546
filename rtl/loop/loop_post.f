mnm_loop_post_pkg.sv
mnm_loop_post_out.sv
mnm_loop_post_bits.sv
mnm_loop_post_advance.sv
mnm_loop_post.sv
