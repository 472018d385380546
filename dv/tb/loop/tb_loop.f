../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/loop/loop.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/loop/loop_chk.f
mnm_loop_model_pkg.sv
tb_loop.sv
