../../../rtl/mnm_pkg.sv
-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
-F ../../../rtl/host/host.f
-F ../../../rtl/host/host_chk.f
tb_mnm_host.sv
