[tasks]
axi   fv_axi
wptr  fv_wptr
data  fv_data
cover fv_cover
cover_data fv_cover_data

[options]
axi: mode bmc
axi: depth 15
wptr: mode bmc
wptr: depth 10
data: mode bmc
data: depth 24
cover: mode cover
cover: depth 12
cover_data: mode cover
cover_data: depth 24

[engines]
axi: abc bmc3
wptr: abc bmc3
data: abc bmc3
cover: smtbmc yices
cover_data: smtbmc yices

[script]
fv_axi: read_slang -G FULL_PATH=0 -D FV_AXI -D SYNTHESIS -D FORMAL -f host_rec.f --top mnm_host_rec_fv
fv_wptr: read_slang -G FULL_PATH=0 -D FV_WPTR -D SYNTHESIS -D FORMAL -f host_rec.f --top mnm_host_rec_fv
fv_data: read_slang -D FV_DATA -D SYNTHESIS -D FORMAL -f host_rec.f --top mnm_host_rec_fv
fv_cover: read_slang -G FULL_PATH=0 -D FV_WPTR -D FV_COVER -D SYNTHESIS -D FORMAL -f host_rec.f --top mnm_host_rec_fv
fv_cover_data: read_slang -D FV_COVER_DATA -D SYNTHESIS -D FORMAL -f host_rec.f --top mnm_host_rec_fv
prep -top mnm_host_rec_fv

[files]
host_rec.f
../../rtl/mnm_pkg.sv
../../rtl/host/mnm_host_pkg.sv
../../rtl/common/mnm_ram_2p_flops.sv
../../rtl/common/mnm_ram_2p.sv
../../rtl/common/mnm_sync_fifo.sv
../../rtl/host/mnm_host_ring_regs.sv
../../rtl/host/mnm_host_rec_arb.sv
../../rtl/host/mnm_host_ring.sv
../../rtl/host/mnm_host_axi.sv
mnm_host_rec_fv.sv
