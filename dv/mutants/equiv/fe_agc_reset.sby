# Equivalence of mnm_fe_agc and its mutated copy from reset, run by
# dv/mutants/run.sh in the copy, which keeps the unmutated file in original/

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS mutant.sv --top mnm_fe_agc
rename mnm_fe_agc mnm_fe_agc_mutant
read_slang -D SYNTHESIS original.sv --top mnm_fe_agc
read_verilog -formal -sv mnm_fe_agc_eq.sv
prep -top mnm_fe_agc_eq

[files]
mutant.sv ../../../rtl/fe/mnm_fe_agc.sv
original.sv ../../../original/rtl/fe/mnm_fe_agc.sv
mnm_fe_agc_eq.sv
