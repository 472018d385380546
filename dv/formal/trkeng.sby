# Context ownership of the tracking engines at four channels (prove) and
# their block timing at four and at the shipped 24 channels (time4, time).
# The ownership proof assumes both engines idle at every processed block
# boundary, and the timing proofs assert that from processed boundaries
# 1280 cycles apart.
# The script cuts the context words, commit shadow, stored updates,
# generations, block numbers and Gold states to free values, and the
# wrappers give the code NCO free outputs and the RAMs a free read word,
# which only adds traces. Left out are a core reset after the first cycle
# and the engine clock gates.

[tasks]
prove
time4 timing
time timing

[options]
prove: mode prove
prove: depth 12
timing: mode prove
timing: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -f trkeng.f --top mnm_trkeng_fv
prove: prep -top mnm_trkeng_fv
time4: read_slang -G CHANNELS=4 -D SYNTHESIS -D FORMAL -f trkeng.f --top mnm_trkeng_time_fv
time: read_slang -D SYNTHESIS -D FORMAL -f trkeng.f --top mnm_trkeng_time_fv
timing: prep -top mnm_trkeng_time_fv
cutpoint w:*u_ctl.ctx_q w:*u_sched.commit_shadow_q w:*u_sched.bypass_entry_q w:*u_sched.generation_q
cutpoint w:*u_sched.end_block_q w:*u_sched.block_q w:*u_prop.stop_block_q w:*u_prop.resume_block_q
cutpoint w:*u_jump.g1_q w:*u_jump.g2_q w:*u_jump.target_q w:*u_jump.history_q

[files]
trkeng.f
../../rtl/mnm_pkg.sv
../../rtl/trk/mnm_trk_pkg.sv
mnm_ram_2p_free.sv
../../rtl/trk/mnm_codegen_jump.sv
../../rtl/trk/mnm_trkeng_store.sv
../../rtl/trk/mnm_trkeng_ctxarb.sv
../../rtl/trk/mnm_trkeng_sched.sv
../../rtl/trk/mnm_trkeng_dp.sv
../../rtl/trk/mnm_trkeng_ctl.sv
../../rtl/trk/mnm_trkeng_prop.sv
../../rtl/trk/mnm_trkeng.sv
mnm_trkeng_fv_dut.svh
mnm_trkeng_fv.sv
mnm_trkeng_time_fv.sv
