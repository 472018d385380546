../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/trk/trk.f
-F ../../../rtl/trk/trk_chk.f
tb_trk_smoke.sv
