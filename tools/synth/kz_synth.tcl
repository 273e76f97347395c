# gatesyn script of make synth: one top at the slow corner, and the reports that kz_synth_report.py reads

# Options, each a list of the values given
set known {-top -f -sdc -out -lib -lef -rc -dont_use -define -param -reset -class -effort -goal -seed -threads
  -stages -same_polarity}
foreach {key value} $argv {
  if {$key ni $known} { error "kz_synth: unknown option $key" }
  lappend opt($key) $value
}
foreach key $known { lappend opt($key) }
set out $opt(-out)

# Sources of the file list, with ${NAME} from the environment
set channel [open $opt(-f)]
regsub -all -line {//.*$} [read $channel] {} text
close $channel
regsub -all {\$\{?(\w+)\}?} $text {$::env(\1)} text
set rtl [concat -top $opt(-top) [subst -nocommands -nobackslashes $text]]
foreach item $opt(-define) { lappend rtl -define $item }
foreach item $opt(-param) { lappend rtl -parameter $item }

# Synthesis
if {[lindex $opt(-same_polarity) 0] eq "1"} { set_design_rules -same_polarity }
read_liberty {*}$opt(-lib)
read_lef {*}$opt(-lef)
flow_source $opt(-rc)
set_dont_use -quiet $opt(-dont_use)
set_thread_count $opt(-threads)
read_rtl {*}$rtl
if {$opt(-reset) ne ""} { set_reset_inputs $opt(-reset) }
read_sdc $opt(-sdc)
set stages {}
if {$opt(-stages) ne ""} { set stages [list -stages [lindex $opt(-stages) 0]] }
synthesize -effort $opt(-effort) -goal $opt(-goal) -seed $opt(-seed) {*}$stages
write_netlist $out/netlist.v

# Summary, every failing endpoint and the worst path
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_checks -format end -slack_max 0 -path_count 1000000 > $out/failing.rpt
report_checks -path_count 1 > $out/paths_worst.rpt

# Registers and macros by unit, the first instance called u_* in their path
set ends(macros) {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set is_end($name) 1
  set unit top
  regexp {^(?:[^.]*\.)*?(u_[^.]*)\.} $name -> unit
  lappend ends($unit) $cell
  if {[get_property $cell is_macro] || [get_property $cell is_memory]} {
    lappend ends(macros) $cell
  } else {
    incr registers($unit)
  }
}
set channel [open $out/units.rpt w]
foreach unit [lsort [array names registers]] { puts $channel "$unit $registers($unit)" }
puts $channel "macros [llength $ends(macros)]"
close $channel

# Path classes from the queries of synth.mk, where [ends UNIT..] are the
# registers and macros of units and [fanin UNIT..] the logic that feeds them
proc ends {args} {
  return [concat {*}[lmap unit $args { set ::ends($unit) }]]
}
proc fanin {args} {
  set pins [get_pins -of_objects [ends {*}$args] -filter "direction == input && is_register_clock == false"]
  return [lmap cell [get_fanin -to $pins -only_cells] {
    if {[info exists ::is_end([get_full_name $cell])]} continue
    set cell
  }]
}

# A query that ends in -avoid CELLS is timed with those cells taken out
proc paths {file args} {
  set avoid {}
  if {[lindex $args end-1] eq "-avoid"} {
    set avoid [lindex $args end]
    set args [lrange $args 0 end-2]
    set_disable_timing $avoid
  }
  report_checks -path_count 1 {*}$args >> $file
  if {$avoid ne ""} { unset_disable_timing $avoid }
}
foreach class $opt(-class) {
  set file $out/paths_[lindex $class 0].rpt
  file delete $file
  foreach query [lrange $class 1 end] { eval [list paths $file] $query }
}
