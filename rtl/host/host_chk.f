mnm_host_chk.sv
