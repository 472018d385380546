# =============================================================================
# sram_buffers.tcl : one buffer behind every loaded SRAM output
# =============================================================================

# repair_design leaves nets driven by a macro alone, so an SRAM output that
# fans out stays over its 0.064 pF limit. A buffer is put behind each one, and
# repair then builds the tree from that buffer.
set count 0
foreach cell [get_cells -hierarchical *] {
  if {![string match "RM_IHPSG13_*" [get_property $cell ref_name]]} {
    continue
  }
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 0} {
      continue
    }
    if {[llength [get_pins -quiet -of_objects $net -filter "direction == input"]] == 0} {
      continue
    }
    insert_buffer -buffer_cell sg13g2_buf_4 -net $net -buffer_name sram_out_buffer_$count \
      -net_name sram_out_net_$count
    incr count
  }
}
puts "sram_buffers: $count SRAM outputs buffered"
