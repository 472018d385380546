mnm_trk_pkg.sv
mnm_codegen_jump.sv
mnm_codegen.sv
