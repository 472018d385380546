../../../rtl/lint/waivers.vlt
../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/pwr/pwr.f
-F ../../../rtl/pwr/pwr_chk.f
+incdir+.
tb_pwr.sv
