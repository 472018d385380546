../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/loop/loop_post.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/loop/loop_post_chk.f
../../tests/common/mnm_tb_pkg.sv
../../tests/common/mnm_tb_watchdog.sv
+incdir+.
tb_loop_post.sv
