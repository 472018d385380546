# =============================================================================
# elab.tcl : Yosys elaboration with latch, loop and driver checks
# =============================================================================
#
# Run as: yosys -c rtl/lint/elab.tcl, with TOP, FILE_LIST and PDK_ROOT set.

foreach name {TOP FILE_LIST PDK_ROOT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "elab: $name is not set"
    exit 1
  }
}

set top $::env(TOP)
set file_list $::env(FILE_LIST)
set build_dir [expr {[info exists ::env(BUILD_DIR)] ? $::env(BUILD_DIR) : "build/elab"}]
file mkdir $build_dir
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Black boxes
# -----------------------------------------------------------------------------
# The clock gate cell and the SRAM macros come from their Liberty views
set stdcell_lib $libs/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
set sram_libs [glob -nocomplain $libs/sg13g2_sram/lib/*_typ_1p20V_25C.lib]
if {![file exists $stdcell_lib] || [llength $sram_libs] == 0} {
  puts "elab: Liberty files not found under $libs"
  exit 1
}
yosys read_liberty -lib $stdcell_lib
foreach lib $sram_libs {
  yosys read_liberty -lib $lib
}

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The acquisition lanes unroll to more iterations than the default limit
yosys read_slang -D SYNTHESIS --ignore-assertions --unroll-limit 1000000 -F $file_list --top $top
yosys hierarchy -check -top $top
yosys proc

# -----------------------------------------------------------------------------
# Latches
# -----------------------------------------------------------------------------
# A latch is allowed only inside mnm_clk_gate, either inferred from its
# behavioural model or as the gate cell itself
yosys select -set latches t:\$*latch* t:\$*LATCH* t:sg13g2_dl\[hl\]* t:sg13g2_slgcp* %u %u %u
yosys select -set clock_gate a:src=*mnm_clk_gate.sv:*
yosys select -set stray_latches @latches @clock_gate %d
yosys tee -q -o $build_dir/$top.latches.txt select -list @stray_latches
set listing [open $build_dir/$top.latches.txt r]
set stray [lsearch -all -inline -not [split [string trim [read $listing]] "\n"] {}]
close $listing
if {[llength $stray] != 0} {
  puts "elab: [llength $stray] latches outside mnm_clk_gate"
  foreach cell $stray {
    puts "  $cell"
  }
  exit 1
}

# -----------------------------------------------------------------------------
# Undriven variables
# -----------------------------------------------------------------------------
# read_slang drives every undriven variable bit from an all-x buffer that has
# no source location, so those buffers are counted in the RTLIL dump
set dump_file $build_dir/$top.elab.il
yosys write_rtlil $dump_file
set dump [open $dump_file r]
set undriven {}
set has_src 0
set cell_type ""
set all_x_input 0
foreach line [split [read $dump] "\n"] {
  set line [string trim $line]
  if {[string match "attribute \\src *" $line]} {
    set has_src 1
  } elseif {[regexp {^cell (\S+) } $line -> cell_type]} {
    set all_x_input 0
  } elseif {$cell_type eq "\$buf" && [regexp {^connect \\A \d+'x+$} $line]} {
    set all_x_input 1
  } elseif {$cell_type eq "\$buf" && [regexp {^connect \\Y (.+)$} $line -> target]} {
    if {$all_x_input && !$has_src} {
      lappend undriven $target
    }
  } elseif {$line eq "end"} {
    set cell_type ""
    set has_src 0
  } elseif {[string match "wire *" $line]} {
    set has_src 0
  }
}
close $dump
if {[llength $undriven] != 0} {
  puts "elab: [llength $undriven] undriven signals"
  foreach target $undriven {
    puts "  $target"
  }
  exit 1
}

# -----------------------------------------------------------------------------
# Loops and drivers
# -----------------------------------------------------------------------------
yosys flatten
yosys opt_clean
yosys check -assert

yosys stat
puts "elab: $top clean"
