# Figures for the layout report, after extraction of the routed design

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Reset assertion paths, through the flops' clear-to-output arcs
set ::sta_preset_clear_arcs_enabled 1

# Slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

# Worst slack of the paths that cross the block's boundary, by kind
set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set boundary [list \
  input-register [list -from $data_inputs -to [all_registers -data_pins]] \
  register-output [list -from [all_registers -clock_pins] -to [all_outputs]] \
  input-output [list -from $data_inputs -to [all_outputs]] \
  reset-output [list -from [get_ports rst_ni] -to [all_outputs]]]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    foreach {kind query} $boundary {
      set worst none
      foreach path_end [find_timing_paths {*}$query -path_delay $side -corner $corner] {
        set slack [get_property $path_end slack]
        if {$worst eq "none" || $slack < $worst} {
          set worst $slack
        }
      }
      if {$worst ne "none"} {
        set worst [format %.2f $worst]
      }
      puts $report "boundary $corner $check $kind $worst"
    }
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $report "unrouted $unrouted"
puts $report "routed [design_is_routed]"

close $report
