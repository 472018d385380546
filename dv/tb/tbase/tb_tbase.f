../../../rtl/lint/waivers.vlt
../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/tbase/tbase.f
-F ../../../rtl/tbase/tbase_chk.f
tb_tbase.sv
