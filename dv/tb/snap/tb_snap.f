../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/snap/snap.f
-F ../../../rtl/snap/snap_chk.f
tb_snap.sv
