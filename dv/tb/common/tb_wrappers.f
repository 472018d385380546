-F ../../../rtl/common/common.f
-F ../../../rtl/checkers/checkers.f
../../tests/common/mnm_tb_pkg.sv
../../tests/common/mnm_tb_watchdog.sv
tb_wrappers_sync_fifo.sv
tb_wrappers_async_fifo.sv
tb_wrappers_ram.sv
tb_wrappers_rst_sync.sv
tb_wrappers_clk_gate.sv
tb_wrappers_iso_clamp.sv
tb_wrappers_checkers.sv
tb_wrappers.sv
