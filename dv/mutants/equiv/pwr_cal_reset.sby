# Equivalence of mnm_pwr_cal and its mutated copy from reset, run by
# dv/mutants/run.sh in the copy, which keeps the unmutated file in original/

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS mutant.sv mnm_sync2.sv --top mnm_pwr_cal
hierarchy -top mnm_pwr_cal
flatten
rename mnm_pwr_cal mnm_pwr_cal_mutant
hierarchy -top mnm_pwr_cal_mutant
read_slang -D SYNTHESIS original.sv mnm_sync2.sv --top mnm_pwr_cal
read_verilog -formal -sv mnm_pwr_cal_eq.sv
prep -top mnm_pwr_cal_eq

[files]
mutant.sv ../../../rtl/pwr/mnm_pwr_cal.sv
original.sv ../../../original/rtl/pwr/mnm_pwr_cal.sv
../../../rtl/common/mnm_sync2.sv
mnm_pwr_cal_eq.sv
