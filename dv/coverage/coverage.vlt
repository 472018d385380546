`verilator_config

// Each RTL file is seen through the bench folder that lists it
// (dv/tb/fe/../../../rtl/...), so every pattern names a testbench file stem
// and never a folder alone.
coverage_off -file "dv/tb/*/tb_*"
coverage_off -file "dv/tb/*/tests_*"
coverage_off -file "*mnm_tb_*"
coverage_off -file "*mnm_loop_model_pkg.sv"
