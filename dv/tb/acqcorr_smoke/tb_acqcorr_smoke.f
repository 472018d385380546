../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/acq/acqcorr.f
-F ../../../rtl/acq/acqcorr_chk.f
tb_acqcorr_smoke.sv
