mnm_snap_chk.sv
