# Layout partition of one build
# The flow has read the partition module with its default parameters, or
# with the reduced ones that the partition sets. Where the partition names
# an instance instead, read the whole build again and take the module as the
# build elaborates it there, so that it has the build's parameters.
set top $::env(DESIGN_NAME)
if {[info exists ::env(LAT_PART_INST)] && $::env(LAT_PART_INST) ne ""} {
  yosys design -reset
  source $::env(SCRIPTS_DIR)/synth_stdcells.tcl
  yosys read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
    --top lat_pmc {*}$::env(VERILOG_DEFINES) {*}$::env(VERILOG_FILES)
  yosys setattr -unset init
  yosys rename "${top}\$lat_pmc.$::env(LAT_PART_INST)" $top
  yosys hierarchy -top $top
}

# Cut the child instances that are partitions of their own. Their pins
# become ports of this partition, like the wires between two units.
if {[info exists ::env(LAT_PART_CUT)] && [string trim $::env(LAT_PART_CUT)] ne ""} {
  set cells [yosys tee -q -s result.string select -list $top/c:*]
  yosys cd $top
  set cut 0
  foreach cell [split $cells "\n"] {
    set name [string range $cell [expr {[string length $top] + 1}] end]
    foreach pattern [regexp -all -inline {\S+} $::env(LAT_PART_CUT)] {
      if {[regexp "^(${pattern})\$" $name]} {
        yosys rename $name "lat_cut_[regsub -all {[^A-Za-z0-9_]} $name _]"
        incr cut
        break
      }
    }
  }
  yosys cd
  if {$cut == 0} {
    error "partition: no cell of $top matches $::env(LAT_PART_CUT)"
  }
  puts "partition: cutting $cut child instances of $top"
  yosys expose -evert -sep __ $top/c:lat_cut_*

  # Clock and reset reach every partition from the block ports
  yosys delete -port $top/w:lat_cut_*__i_clk $top/w:lat_cut_*__i_rst_n
  yosys hierarchy -top $top
}

# Drop outputs that only pass an input through, or repeat another output.
# Such a wire runs from its source to its sinks outside this partition.
set text_file [file join $::env(RESULTS_DIR) partition_ports.v]
yosys opt_clean
yosys select $top
yosys write_verilog -noattr -selected $text_file
yosys select -clear
set handle [open $text_file r]
set text [read $handle]
close $handle
set inputs {}
set outputs {}
foreach {line direction name} [regexp -all -inline -line {^\s*(input|output)\s+(?:\[[0-9:]+\]\s+)?(\S+);} $text] {
  if {$direction eq "input"} {
    lappend inputs $name
  } else {
    lappend outputs $name
  }
}
set seen {}
set dropped 0
foreach {line name source} [regexp -all -inline -line {^\s*assign\s+(\S+)\s*=\s*(.+);\s*$} $text] {
  if {[lsearch -exact $outputs $name] < 0} {
    continue
  }
  set passed 1
  foreach word [regexp -all -inline {[A-Za-z_][A-Za-z0-9_]*} $source] {
    if {[lsearch -exact $inputs $word] < 0} {
      set passed 0
    }
  }
  if {[regexp {'} $source]} {
    set passed 0
  }
  if {$passed || [dict exists $seen $source]} {
    yosys delete -port $top/w:$name
    incr dropped
  } else {
    dict set seen $source $name
  }
}
yosys hierarchy -top $top

# Drop the cut children's outputs that nothing here reads any more. Such a
# port is named in the port list and in its two declarations only.
yosys opt_clean -purge
yosys select $top
yosys write_verilog -noattr -selected $text_file
yosys select -clear
set handle [open $text_file r]
set text [read $handle]
close $handle
foreach name $inputs {
  if {[string match lat_cut_* $name] && [llength [regexp -all -inline "\\m${name}\\M" $text]] <= 3} {
    yosys delete -port $top/w:$name
    incr dropped
  }
}
puts "partition: dropped $dropped pass-through, repeated or unread ports of $top"
yosys hierarchy -top $top
