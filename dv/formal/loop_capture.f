mnm_pkg.sv
mnm_loop_pkg.sv
mnm_loop_capture.sv
mnm_loop_capture_fv.sv
