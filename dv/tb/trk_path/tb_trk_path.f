../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/trk/trk.f
-F ../../../rtl/trk/trk_chk.f
-F ../../../rtl/loop/loop.f
-F ../../../rtl/loop/loop_chk.f
-F ../../../rtl/loop/loop_post.f
-F ../../../rtl/loop/loop_post_chk.f
../../tests/common/mnm_tb_pkg.sv
tb_trk_path.sv
