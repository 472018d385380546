mnm_snap_pkg.sv
mnm_snap_replay.sv
mnm_snap.sv
