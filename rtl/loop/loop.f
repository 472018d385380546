mnm_loop_pkg.sv
mnm_loop_capture.sv
mnm_loop_rom.sv
mnm_loop_seq.sv
mnm_loop_cordic.sv
mnm_loop_mac.sv
mnm_loop_div.sv
mnm_loop_filter.sv
mnm_loop_datapath.sv
mnm_loop_status.sv
mnm_loop_prop.sv
mnm_loop.sv
