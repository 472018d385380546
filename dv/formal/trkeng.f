mnm_pkg.sv
mnm_trk_pkg.sv
mnm_ram_2p_free.sv
mnm_codegen_jump.sv
mnm_trkeng_store.sv
mnm_trkeng_ctxarb.sv
mnm_trkeng_sched.sv
mnm_trkeng_dp.sv
mnm_trkeng_ctl.sv
mnm_trkeng_prop.sv
mnm_trkeng.sv
mnm_trkeng_fv.sv
mnm_trkeng_time_fv.sv
