-F ../../../rtl/mnm_top_chk.f
mnm_tb_fe_player.sv
mnm_tb_axi_mem.sv
mnm_tb_pwr_ctrl.sv
+incdir+.
tb_top_bind.sv
tb_top.sv
