# Synthesis summary at the slow corner
proc fail {message} {
  puts "report: FAIL $message"
  exit 1
}

foreach name {LAT_NETLIST LAT_STAT LAT_SDC FLOW_HOME} {
  if {![info exists ::env($name)]} {
    fail "$name is not set"
  }
}
foreach file [list $::env(LAT_NETLIST) $::env(LAT_STAT) $::env(LAT_SDC)] {
  if {![file readable $file]} {
    fail "missing $file"
  }
}

# Read the cell table of the flow's statistics
puts "report: reading $::env(LAT_STAT)"
set stat [open $::env(LAT_STAT)]
set state header
set cell_total -1
set cell_sum 0
set area -1
while {[gets $stat line] >= 0} {
  if {$state eq "header" && [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count]} {
    set cell_total $count
    set state table
  } elseif {$state eq "table"} {
    if {[regexp {^\s+(\d+)\s+\S+\s+\S+_ASAP7_75t_R$} $line -> count]} {
      incr cell_sum $count
    } elseif {$line eq ""} {
      set state tail
    } else {
      fail "unparsed cell line '$line'"
    }
  } elseif {[regexp {^\s+Chip area for module '\\lat_pmc': ([0-9.]+)$} $line -> value]} {
    set area $value
  }
}
close $stat
if {$cell_total < 0 || $area < 0} {
  fail "no cell count or chip area in $::env(LAT_STAT)"
}
if {$cell_sum != $cell_total} {
  fail "cell table sums to $cell_sum, total line gives $cell_total"
}

# Load the netlist at the slow corner
puts "report: timing $::env(LAT_NETLIST)"
suppress_msg 1212
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {AO_RVT_SS INVBUF_RVT_SS OA_RVT_SS SEQ_RVT_SS SIMPLE_RVT_SS} {
  set files [glob -nocomplain $lib_dir/asap7sc7p5t_${lib}_nldm_*.lib*]
  if {[llength $files] != 1} {
    fail "expected one $lib library, found [llength $files]"
  }
  read_liberty [lindex $files 0]
}
read_verilog $::env(LAT_NETLIST)
link_design lat_pmc
read_sdc $::env(LAT_SDC)
if {[llength [get_cells *]] != $cell_total} {
  fail "netlist holds [llength [get_cells *]] cells, statistics give $cell_total"
}

# Leave the reset fan-out out of the setup report. The synchronous reset
# reaches thousands of flops and its buffer tree is only built at placement,
# so its delay in the synthesized netlist says nothing about the final one.
set_false_path -from [get_ports i_rst_n]

# Print the figures and the ten worst paths
puts [format "report: cells %d" $cell_total]
puts [format "report: area %.1f um2" $area]
puts [format "report: worst setup slack %.1f ps" [sta::worst_slack -max]]
set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -sort_by_slack]
if {[llength $paths] == 0} {
  fail "no constrained setup path"
}
puts "report: slack (ps), startpoint, endpoint"
foreach path $paths {
  puts [format "report:   %8.1f  %s  %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
}
