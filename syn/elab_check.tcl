# Elaboration checks for make elab
yosys hierarchy -check -top lat_pmc

# Find nets that nothing drives
set netlist_file [file join $::env(ELAB_DIR) elab_read.il]
yosys write_rtlil $netlist_file
set handle [open $netlist_file r]
set netlist [read $handle]
close $handle
set undriven {}
set module ""
foreach line [split $netlist "\n"] {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  }
  if {[regexp {^\s+cell \$buf } $line]} {
    set in_buf 1
    set buf_x 0
  }
  if {[info exists in_buf] && $in_buf} {
    if {[regexp {^\s+connect \\A [0-9]+'x+$} $line]} {
      set buf_x 1
    }
    if {[regexp {^\s+connect \\Y (.+)$} $line -> target] && $buf_x} {
      lappend undriven "$module $target"
    }
    if {[regexp {^\s+end$} $line]} {
      set in_buf 0
    }
  }
}
if {[llength $undriven] > 0} {
  foreach entry $undriven {
    yosys log "elab: undriven net $entry"
  }
  error "elab: [llength $undriven] undriven nets"
}

# Lower processes and flatten
yosys proc
yosys flatten
yosys opt_clean

# Refuse latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_*

# Refuse multiply driven nets and combinational loops
yosys check -assert
yosys log "elab: no latch, no loop, no undriven or multiply driven net"
yosys stat -top lat_pmc
