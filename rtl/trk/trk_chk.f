mnm_codegen_chk.sv
mnm_trkeng_ctl_chk.sv
mnm_trkeng_chk.sv
mnm_trkeng_own_chk.sv
