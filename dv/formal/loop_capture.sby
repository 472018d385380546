[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f loop_capture.f --top mnm_loop_capture_fv
prep -top mnm_loop_capture_fv

[files]
loop_capture.f
../../rtl/mnm_pkg.sv
../../rtl/loop/mnm_loop_pkg.sv
../../rtl/loop/mnm_loop_capture.sv
mnm_loop_capture_fv.sv
