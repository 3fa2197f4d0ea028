# slack of the routed design at each corner, and nets left without wires
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

puts "== corners"
foreach corner $::env(CORNERS) {
  puts [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

puts "== routing"
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signal nets $signal_nets"
puts "unrouted nets $unrouted"
