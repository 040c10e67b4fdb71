proc read_file_list {path} {
  set files {}
  set includes {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[string match {+incdir+*} $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } else {
        lappend files $word
      }
    }
  }
  close $handle
  return [list $files $includes]
}

set top $::env(TOP)
set out $::env(OUT)
set units $::env(UNITS)
set cells {}
set area {}
set registers {}
set worst {}
set endpoint {}

# LIBRARIES
foreach lib $::env(LIBS) {
  read_liberty $lib
}
set_dont_use $::env(DONT_USE)
set_thread_count $::env(THREADS)

# DESIGN
# Each unit keeps its own module so that area and paths can be reported per unit.
lassign [read_file_list $::env(RTL_F)] files includes
set options [list -top $top]
foreach dir $includes {
  lappend options -include $dir
}
read_rtl {*}$options {*}$files
if {[llength $units] > 0} {
  set_keep_hierarchy {*}[lmap unit $units {string cat abt_ $unit}]
}
set_design_rules -same_polarity
read_sdc $::env(SDC)

# AIM
# gatesyn sizes every path to meet its own layout estimate and trades the rest for area, but
# the reports below time with ideal clocks, fan-out wire loads and no buffers. Multiplier
# and adder stages then come out up to 10 % of the period late in the reports while the
# estimate meets. Building for 85 % of the period keeps the reports at or under the SDC's
# clock. The SDC and the reported slacks keep the full period.
set_layout_estimate -figures {aim 0.85}

# CLOCK GATING
# The solver's span registers all load one normalized tap word. Behind gates that word drives
# their data pins directly, and gatesyn leaves such trees to layout (FLOW-045), so the reports
# time it unbuffered and it misses the clock by up to 94 ps. With their multiplexers kept the
# word is buffered in synthesis. The filter bank has gates for 188 bits only, and its layout
# with them missed hold by 2 ps on a register-file address net, so it is left without.
set gated [expr {$top ne "abt_fbank"}]
if {$gated} {
  set_clock_gating -cells ICGx1_ASAP7_75t_R -except {*u_start.u_solve.span_q* u_fbank/*}
}

# The inner stages guide the equivalence checker and leave the netlist as it is.
set options {}
if {[info exists ::env(STAGES)] && $::env(STAGES) ne ""} {
  lappend options -stages $::env(STAGES)
}
synthesize {*}$options
if {$gated && [info exists ::env(STAGES)] && $::env(STAGES) ne ""} {
  write_hints $::env(STAGES)
}
report_results

# NETLIST AND CELLS
write_netlist -flat -paths $out/$top.v
report_cell_usage > $out/cells.txt

# UNIT SUMMARY
# One line per unit and one for the top level's own cells: area, flip-flops, worst setup slack
# at a register or macro input, and that endpoint. Macros count as registers in the query.
proc lookup {table key default} {
  if {[dict exists $table $key]} {
    return [dict get $table $key]
  }
  return $default
}

proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  dict incr cells $unit
  dict set area $unit [expr {[lookup $area $unit 0.0] + [get_property $cell area]}]
}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    dict incr registers [unit_of [get_full_name $cell]]
  }
}
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach macro [get_cells * -filter is_macro] {
  lappend endpoints {*}[get_pins -of_objects $macro -filter {direction == input}]
}
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  set name [get_full_name $pin]
  set unit [unit_of [string range $name 0 [expr {[string last / $name] - 1}]]]
  if {$slack < [lookup $worst $unit 1e30]} {
    dict set worst $unit $slack
    dict set endpoint $unit [get_full_name $pin]
  }
}

set handle [open $out/units.tsv w]
puts $handle [join {unit cells area registers slack endpoint} \t]
foreach unit [concat [lmap unit $units {string cat u_ $unit}] top] {
  set slack [lookup $worst $unit 1e30]
  puts $handle [join [list $unit [lookup $cells $unit 0] \
      [format %.3f [lookup $area $unit 0.0]] [lookup $registers $unit 0] \
      [expr {$slack < 1e29 ? [format %.1f $slack] : "-"}] [lookup $endpoint $unit -]] \t]
}
close $handle

# TIMING
report_worst_slack -max > $out/timing.rpt
report_checks -path_count 20 -format end >> $out/timing.rpt
report_checks -path_count 5 > $out/paths.rpt
foreach unit $units {
  report_checks -to [get_cells u_$unit/*] >> $out/paths.rpt
}

# RECOVERY
# The worst releases of an asynchronous set or clear, which the reports above leave out. Hold
# is not timed here, so removal is left to layout.
report_checks -to [get_pins -quiet -hierarchical */SETN */RESETN] -path_count 20 -format end \
  > $out/recovery.rpt
report_checks -to [get_pins -quiet -hierarchical */SETN */RESETN] >> $out/recovery.rpt
