[tasks]
fifo4     fv_fifo
fifo8     fv_fifo
cover4    fv_fifo
slots     fv_fe
run       fv_fe
overflow  fv_fe
cover_overflow fv_fe
cover     fv_fe

[options]
multiclock on
fifo4: mode prove
fifo4: depth 24
fifo8: mode prove
fifo8: depth 24
cover4: mode cover
cover4: depth 40
slots: mode prove
slots: depth 36
run: mode prove
run: depth 36
overflow: mode bmc
overflow: depth 34
cover_overflow: mode cover
cover_overflow: depth 34
cover: mode cover
cover: depth 40

[engines]
fifo4: smtbmc yices
fifo8: smtbmc yices
cover4: smtbmc yices
slots: smtbmc yices
run: smtbmc yices
overflow: smtbmc yices
cover_overflow: smtbmc yices
cover: smtbmc yices

[script]
fifo4: read_slang -G DEPTH_LOG2=2 -G WIDTH=2 -D SYNTHESIS -D FORMAL -f fifo.f --top mnm_async_fifo_fv
fifo8: read_slang -G DEPTH_LOG2=3 -G WIDTH=5 -D SYNTHESIS -D FORMAL -f fifo.f --top mnm_async_fifo_fv
cover4: read_slang -G DEPTH_LOG2=2 -G WIDTH=2 -D SYNTHESIS -D FORMAL -f fifo.f --top mnm_async_fifo_fv
fv_fifo: prep -top mnm_async_fifo_fv
slots: read_slang -D SYNTHESIS -D FORMAL -D FE_PROOF_SLOTS -f fe.f --top mnm_fe_fv
run: read_slang -D SYNTHESIS -D FORMAL -D FE_PROOF_RUN -f fe.f --top mnm_fe_fv
overflow: read_slang -D SYNTHESIS -D FORMAL -D FE_PROOF_OVERFLOW -f fe.f --top mnm_fe_fv
cover_overflow: read_slang -D SYNTHESIS -D FORMAL -D FE_PROOF_OVERFLOW -f fe.f --top mnm_fe_fv
cover: read_slang -D SYNTHESIS -D FORMAL -D FE_PROOF_SLOTS -f fe.f --top mnm_fe_fv
fv_fe: prep -top mnm_fe_fv
overflow: cutpoint w:*u_fifo.wr_ready_q
cover_overflow: cutpoint w:*u_fifo.wr_ready_q

[files]
fifo.f
fe.f
../../rtl/mnm_pkg.sv
../../rtl/common/mnm_sync2.sv
../../rtl/common/mnm_rst_sync.sv
../../rtl/common/mnm_async_fifo.sv
../../rtl/fe/mnm_fe_blank.sv
../../rtl/fe/mnm_fe_agc.sv
../../rtl/fe/mnm_fe_decim.sv
../../rtl/fe/mnm_fe.sv
mnm_async_fifo_fv.sv
mnm_fe_fv.sv
