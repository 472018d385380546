mnm_trk_pkg.sv
mnm_codegen_jump.sv
mnm_codegen.sv
mnm_trkeng_store.sv
mnm_trkeng_ctxarb.sv
mnm_trkeng_sched.sv
mnm_trkeng_dp.sv
mnm_trkeng_ctl.sv
mnm_trkeng.sv
