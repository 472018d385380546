# =============================================================================
# unit_syn.tcl : Yosys mapping of one unit to SG13G2 cells
# =============================================================================

foreach name {TOP FILE_LIST OUT_DIR PDK_ROOT FLOW_HOME CLOCK_PS KEEP_SIZE} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "unit_syn: $name is not set"
    exit 1
  }
}

set top      $::env(TOP)
set out_dir  $::env(OUT_DIR)
set libs     $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set stdcell  $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set srams    [glob -nocomplain $libs/sg13g2_sram/lib/*_slow_1p08V_125C.lib]
set scripts  $::env(FLOW_HOME)/scripts
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Read
# -----------------------------------------------------------------------------
# The clock gate cell and the SRAM macros stay black boxes from Liberty
yosys read_liberty -overwrite -setattr liberty_cell -lib $stdcell {*}$srams
yosys read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --compat=vcs --unroll-limit 1000000 \
  -f $::env(FILE_LIST) --top $top
yosys setattr -unset init
yosys hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
# Modules over the size limit of syn/config.mk are kept and mapped on their
# own, as make synth does. Liberty areas are given in NAND2 equivalents so
# that a module holding a macro is costed like the flow costs it.
set nand2 [rtlil::get_attr -mod -string sg13g2_nand2_1 area]
foreach cell [yosys tee -q -s result.string select -list-mod =A:area =A:liberty_cell %i] {
  set area [rtlil::get_attr -mod -string $cell area]
  rtlil::set_attr -mod -uint $cell gate_cost_equivalent [expr {int($area / $nand2)}]
}

set extra_map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
yosys synth -run :fine
yosys keep_hierarchy -min_cost $::env(KEEP_SIZE)
yosys synth -flatten -run coarse:fine -noabc -extra-map $extra_map
yosys synth -top $top -run fine: -noabc -extra-map $extra_map
yosys chformal -remove
yosys delete t:\$print
yosys opt -purge

# -----------------------------------------------------------------------------
# Technology mapping
# -----------------------------------------------------------------------------
yosys dfflibmap -liberty $stdcell {*}$dont_use_args
yosys opt
yosys setundef -zero

# Same driver and load as the flow gives ABC
set constraints $out_dir/abc.constr
set handle [open $constraints w]
puts $handle "set_driving_cell sg13g2_buf_4"
puts $handle "set_load 6.0"
close $handle
yosys abc -script $scripts/abc_speed.script -liberty $stdcell {*}$dont_use_args \
  -constr $constraints -D $::env(CLOCK_PS)

yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO

# Flops take the name of the register they hold, for readable path reports
yosys rename -wire -suffix _reg t:sg13g2_*df*

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
yosys tee -o $out_dir/$top.stat.txt stat -top $top -liberty $stdcell
yosys check -assert -mapped
yosys write_verilog -noattr -nohex -nodec $out_dir/$top.v
