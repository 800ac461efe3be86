# Synthesis of the bridge at the ASAP7 slow corner

set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)
set started [clock seconds]

# Libraries: cells first, because the first sets the time unit
read_liberty {*}$env(SYNTH_LIBS)

# Design
set sources {}
set list_file [open $env(SYNTH_FILES)]
foreach word [split [read $list_file] "\n"] {
  set word [string trim $word]
  if {$word ne "" && ![string match {[-+]*} $word]} {
    lappend sources $word
  }
}
close $list_file
# Parameters of the top, as NAME=VALUE words
set parameters {}
if {[info exists env(SYNTH_PARAMS)]} {
  foreach parameter $env(SYNTH_PARAMS) {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $top -ignore_assertions {*}$parameters {*}$sources
set_thread_count $env(SYNTH_THREADS)
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $env(SYNTH_SDC)

synthesize -effort $env(SYNTH_EFFORT) -stages $out/stages
write_netlist $out/$top.v

# Results
report_results
report_checks -path_count 5 -format end
# Every failing endpoint, one line each, for the figures per unit
report_checks -path_count 400000 -slack_max 0 -format end
report_design_area

# Ports that miss their budget, by the worst slack of any path through them,
# each with its worst path
set worst_by_port [dict create]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  regsub {\[.*$} [get_full_name $port] {} name
  set slack [get_property $port slack_max]
  if {$slack < 0 && (![dict exists $worst_by_port $name] || $slack < [lindex [dict get $worst_by_port $name] 0])} {
    dict set worst_by_port $name [list $slack $port]
  }
}
puts "Ports with negative slack: [dict size $worst_by_port]"
dict for {name worst} $worst_by_port {
  lassign $worst slack port
  puts "Port $name [get_property $port direction], slack [format %.1f $slack]"
  if {[get_property $port direction] eq "input"} {
    report_checks -from $port -format end
  } else {
    report_checks -to $port -format end
  }
}

# Latest paths of the layout estimate, four of each kind
puts "Paths of the layout estimate"
report_estimate -path_count 4

# Paths between units
# A unit is the first u_* instance above a register or macro. The instances
# named in SYNTH_UNIT_GROUPS hold units, so their u_* instances count apart
# and their own registers form one more unit. For each unit we report the
# worst path from it into any other.
proc unit_of {name groups} {
  set unit {}
  set group top
  set parts [split $name .]
  set last [expr {[llength $parts] - 1}]
  for {set index 0} {$index < $last} {incr index} {
    set part [lindex $parts $index]
    lappend unit $part
    if {[string match u_* $part]} {
      if {[lsearch -exact $groups $part] < 0} {
        return [join $unit .]
      }
      set group [join $unit .]
    }
  }
  return $group
}

if {[info exists env(SYNTH_UNIT_PATHS)] && $env(SYNTH_UNIT_PATHS) ne ""} {
  set cells_by_unit [dict create]
  foreach cell [concat [all_registers -cells] [get_cells -filter "is_macro==1" *]] {
    dict lappend cells_by_unit [unit_of [get_full_name $cell] $env(SYNTH_UNIT_GROUPS)] $cell
  }
  puts "Units: [dict size $cells_by_unit]"
  dict for {unit cells} $cells_by_unit {
    puts "Unit $unit: [llength $cells] registers and macros"
  }
  dict for {unit cells} $cells_by_unit {
    set others {}
    dict for {other other_cells} $cells_by_unit {
      if {$other ne $unit} {
        lappend others {*}$other_cells
      }
    }
    puts "Paths from unit $unit"
    report_checks -from $cells -to $others -path_count 1 -format end
  }
  puts "Paths between units done"
}

# Time and memory of the whole run
set status_file [open /proc/[pid]/status]
set status [read $status_file]
close $status_file
if {![regexp {VmHWM:\s+(\d+)\s+kB} $status -> peak_kb]} {
  error "peak memory not found in /proc/[pid]/status"
}

set summary [open $out/summary.txt w]
puts $summary "worst setup slack (ps): [format %.1f [worst_slack -max]]"
puts $summary "total negative slack (ps): [format %.1f [total_negative_slack -max]]"
puts $summary "wall time (s): [expr {[clock seconds] - $started}]"
puts $summary "peak memory (MB): [expr {$peak_kb / 1024}]"
close $summary
