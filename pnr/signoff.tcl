# SIGN-OFF REPORT
# Setup and hold slack at every corner on the extracted parasitics, and the
# routing state of every signal net, for the layout check.
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK BY CORNER
foreach scene_name $::env(CORNERS) {
  set scene [sta::find_scene $scene_name]
  if {$scene eq "NULL"} {
    error "signoff.tcl: no timing corner $scene_name"
  }
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $signoff [format "corner %s %s worst %s total %s" $scene_name $check \
                     [sta::format_time $worst 1] [sta::format_time $total 1]]
  }
}

# ROUTED NETS
# A net with fewer than two pins needs no wire.
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  } else {
    lappend unrouted [$net getName]
  }
}
puts $signoff "nets $signal_nets routed $routed_nets"
foreach name $unrouted {
  puts $signoff "unrouted $name"
}
close $signoff
