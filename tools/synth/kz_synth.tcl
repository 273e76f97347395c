# gatesyn script: synthesize one top at the slow corner and write the reports that kz_synth_report.py reads

proc fail {text} {
  puts stderr "kz_synth: $text"
  exit 2
}

# Arguments
set top ""
set file_list ""
set sdc ""
set out ""
set wire_rc ""
set reset ""
set effort medium
set goal balanced
set threads 1
set defines {}
set params {}
set libs {}
set lefs {}
set dont_use {}
set classes {}
set every_end {}
set words $argv
while {[llength $words] > 0} {
  set words [lassign $words key]
  if {[llength $words] == 0} {
    fail "$key needs a value"
  }
  set words [lassign $words value]
  switch -- $key {
    -top      { set top $value }
    -f        { set file_list $value }
    -sdc      { set sdc $value }
    -out      { set out $value }
    -rc       { set wire_rc $value }
    -reset    { set reset $value }
    -effort   { set effort $value }
    -goal     { set goal $value }
    -threads  { set threads $value }
    -define   { lappend defines $value }
    -param    { lappend params $value }
    -lib      { lappend libs $value }
    -lef      { lappend lefs $value }
    -dont_use { lappend dont_use $value }
    -class    { lappend classes $value }
    -every    { lappend every_end $value }
    default   { fail "unknown option $key" }
  }
}
foreach {name value} [list -top $top -f $file_list -sdc $sdc -out $out] {
  if {$value eq ""} {
    fail "$name is missing"
  }
}
if {[llength $libs] == 0} {
  fail "no -lib given"
}

# File list: sources, +incdir+ and +define+, with $NAME or ${NAME} from the environment
proc expand_env {text} {
  while {[regexp {\$(\{([A-Za-z_][A-Za-z0-9_]*)\}|([A-Za-z_][A-Za-z0-9_]*))} $text whole _ braced bare]} {
    set name [expr {$braced ne "" ? $braced : $bare}]
    if {![info exists ::env($name)]} {
      fail "the file list names $whole, which the environment does not set"
    }
    set at [string first $whole $text]
    set text [string replace $text $at [expr {$at + [string length $whole] - 1}] $::env($name)]
  }
  return $text
}

proc read_file_list {path} {
  global sources incdirs defines
  if {![file readable $path]} {
    fail "cannot read the file list $path"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  regsub -all {/\*.*?\*/} $text { } text
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word [expand_env [string trim $line]] {
      if {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend incdirs $dir }
        }
      } elseif {[string match +define+* $word]} {
        foreach item [lrange [split $word +] 2 end] {
          if {$item ne ""} { lappend defines $item }
        }
      } elseif {[string match -* $word] || [string match +* $word]} {
        fail "$path: option $word is not understood"
      } else {
        if {![file readable $word]} {
          fail "$path: cannot read $word"
        }
        lappend sources $word
      }
    }
  }
}

set sources {}
set incdirs {}
read_file_list $file_list
file mkdir $out

# Cells, wires and the macro footprints
read_liberty {*}$libs
if {[llength $lefs] > 0} {
  read_lef {*}$lefs
}
if {$wire_rc ne ""} {
  flow_source $wire_rc
}
if {[llength $dont_use] > 0} {
  set_dont_use -quiet $dont_use
}
set_thread_count $threads

# Design
set rtl_options [list -top $top]
foreach dir $incdirs {
  lappend rtl_options -include $dir
}
foreach item $defines {
  lappend rtl_options -define $item
}
foreach item $params {
  lappend rtl_options -parameter $item
}
read_rtl {*}$rtl_options {*}$sources

if {$reset ne ""} {
  set_reset_inputs $reset
}
read_sdc $sdc
synthesize -effort $effort -goal $goal

# Tool reports
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt

# The design is flat, so a register or macro names its unit by the first instance
# called u_* in its path (g_in[3].u_in.g_lane[0].u_lane.front_q[2] is in u_in)
proc unit_of {name} {
  set levels [split [lindex [split $name /] 0] .]
  foreach level [lrange $levels 0 end-1] {
    if {[string match u_* $level]} {
      return $level
    }
  }
  return top
}

set macros {}
foreach cell [get_cells *] {
  if {[get_property $cell is_memory] || [get_property $cell is_macro]} {
    lappend macros $cell
    set is_macro_cell([get_full_name $cell]) 1
  }
}
set registers {}
foreach cell [all_registers -cells] {
  if {![info exists is_macro_cell([get_full_name $cell])]} {
    lappend registers $cell
  }
}
set ends [concat $macros $registers]
foreach cell $ends {
  set name [get_full_name $cell]
  set is_end($name) 1
  lappend unit_ends([unit_of $name]) $cell
}
foreach cell $registers {
  incr unit_registers([unit_of [get_full_name $cell]])
}

set channel [open $out/units.rpt w]
puts $channel "unit registers"
foreach unit [lsort [array names unit_ends]] {
  set count [expr {[info exists unit_registers($unit)] ? $unit_registers($unit) : 0}]
  puts $channel [format "%s %d" $unit $count]
}
puts $channel "macros [llength $macros]"
close $channel

# Class cones: the logic in the fan-in of the registers and macros that a class names
proc data_pins {cells} {
  set pins {}
  foreach pin [get_pins -of_objects $cells -filter "direction == input"] {
    if {![get_property $pin is_register_clock] && ![sta::is_clock_src $pin]} {
      lappend pins $pin
    }
  }
  return $pins
}

foreach item $classes {
  lassign [split $item =] class patterns
  set members {}
  foreach cell $ends {
    set name [get_full_name $cell]
    foreach pattern [split $patterns ,] {
      if {[string match $pattern $name]} {
        lappend members $cell
        break
      }
    }
  }
  if {[llength $members] == 0} {
    fail "class $class names no register or macro"
  }
  set cone {}
  foreach cell [get_fanin -to [data_pins $members] -only_cells] {
    if {![info exists is_end([get_full_name $cell])]} {
      lappend cone $cell
    }
  }
  set class_cone($class) $cone
  set channel [open $out/class_$class.txt w]
  foreach cell $cone {
    puts $channel [get_full_name $cell]
  }
  close $channel
}

# Paths: the worst endpoints overall, those that end or start in each unit, and those through each class
proc path_section {title args} {
  global out
  set channel [open $out/paths.rpt a]
  puts $channel "### $title"
  close $channel
  report_checks {*}$args >> $out/paths.rpt
}

file delete $out/paths.rpt
path_section design -group_path_count 40
foreach unit [lsort [array names unit_ends]] {
  path_section "to $unit" -to $unit_ends($unit) -group_path_count 8
  path_section "from $unit" -from $unit_ends($unit) -group_path_count 8
}
foreach class [lsort [array names class_cone]] {
  if {[llength $class_cone($class)] > 0} {
    path_section "through $class" -through $class_cone($class) -group_path_count 8
  }
}
foreach pattern $every_end {
  set members {}
  foreach cell $ends {
    if {[string match $pattern [get_full_name $cell]]} {
      lappend members $cell
    }
  }
  if {[llength $members] == 0} {
    fail "$pattern names no register or macro"
  }
  path_section "every $pattern" -to $members -group_path_count [llength [data_pins $members]]
}
set outputs [all_outputs]
if {[llength $outputs] > 0} {
  path_section outputs -to $outputs -group_path_count 8
}
set channel [open $out/paths.rpt a]
puts $channel "### end"
close $channel

write_netlist $out/netlist.v
