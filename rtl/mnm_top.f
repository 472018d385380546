mnm_pkg.sv
-F common/common.f
-F trk/trk.f
-F fe/fe.f
-F tbase/tbase.f
-F pwr/pwr.f
-F snap/snap.f
-F acq/acqcorr.f
-F acq/acqctl.f
-F loop/loop.f
-F loop/loop_post.f
-F host/host.f
mnm_top.sv
