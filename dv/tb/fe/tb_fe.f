../../../rtl/lint/waivers.vlt
../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/fe/fe.f
-F ../../../rtl/fe/fe_chk.f
tb_fe.sv
