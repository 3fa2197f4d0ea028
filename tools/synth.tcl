lassign $argv top file_list sdc out_dir threads dont_use
set libraries [lrange $argv 6 end]

# libraries, the RAM macros last because the first sets the time unit
read_liberty -dont_use $dont_use {*}$libraries

# sources from the flat file list
set sources {}
set includes {}
set defines {}
set handle [open $file_list]
set words [regexp -all -inline {\S+} [read $handle]]
close $handle
for {set index 0} {$index < [llength $words]} {incr index} {
  set word [lindex $words $index]
  if {[string match "+incdir+*" $word]} {
    lappend includes {*}[lrange [split [string range $word 8 end] +] 0 end]
  } elseif {$word eq "-I"} {
    lappend includes [lindex $words [incr index]]
  } elseif {$word eq "-D"} {
    lappend defines [lindex $words [incr index]]
  } elseif {[string match "+define+*" $word]} {
    lappend defines {*}[split [string range $word 8 end] +]
  } elseif {![string match "*/macros/*" $word]} {
    # the simulation models of the RAM macros give way to their library cells
    lappend sources $word
  }
}
set options [list -top $top]
foreach include $includes {
  if {$include ne ""} {
    lappend options -include $include
  }
}
foreach define $defines {
  if {$define ne ""} {
    lappend options -define $define
  }
}
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n
read_rtl {*}$options {*}$sources
link_design $top
read_sdc $sdc

# Buffer nets to many register and macro data pins here, because a RAM macro
# pin loads an address net about ten times as much as a register does. Aim
# at 90% of the period, so that the netlist leaves the layout 167 ps for
# wires and the clock tree beyond what the estimate already counts.
set_layout_estimate -figures {pin_trees 4 aim 0.9}

# build
synthesize -effort medium -stages $out_dir/stages

# netlist and reports
file mkdir $out_dir
write_verilog $out_dir/$top.v
puts "== results"
report_results
puts "== area"
report_design_area
puts "== cells"
report_cell_usage
puts "== worst setup slack"
report_worst_slack -max
puts "== worst hold slack"
report_worst_slack -min
puts "== setup paths"
report_checks -path_delay max -group_path_count 5
puts "== layout estimate"
report_estimate -path_count 4
puts "== hold paths"
report_checks -path_delay min -group_path_count 3
