-F mnm_top.f
-F checkers/checkers.f
-F fe/fe_chk.f
-F tbase/tbase_chk.f
-F pwr/pwr_chk.f
-F snap/snap_chk.f
-F acq/acqcorr_chk.f
-F acq/acqctl_chk.f
-F trk/trk_chk.f
-F loop/loop_chk.f
-F loop/loop_post_chk.f
-F host/host_chk.f
