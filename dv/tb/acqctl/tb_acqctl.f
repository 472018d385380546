../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/acq/acqctl.f
-F ../../../rtl/acq/acqctl_chk.f
+incdir+.
tb_acqctl.sv
