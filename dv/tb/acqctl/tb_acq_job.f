../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/acq/acqcorr.f
-F ../../../rtl/acq/acqcorr_chk.f
-F ../../../rtl/acq/acqctl.f
-F ../../../rtl/acq/acqctl_chk.f
../../tests/common/mnm_tb_pkg.sv
../../tests/common/mnm_tb_watchdog.sv
tb_acq_job.sv
