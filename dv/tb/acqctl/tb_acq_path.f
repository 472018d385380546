../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/snap/snap.f
-F ../../../rtl/snap/snap_chk.f
-F ../../../rtl/acq/acqcorr.f
-F ../../../rtl/acq/acqcorr_chk.f
-F ../../../rtl/acq/acqctl.f
-F ../../../rtl/acq/acqctl_chk.f
tb_acq_path.sv
