# OpenSTA on the top-level netlist and the unit netlists, slow corner only
foreach lib $::env(CT_SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(CT_SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(CT_SYN_TOP)
read_sdc $::env(CT_SYN_SDC)

# the reset tree is not buffered before placement, so recovery and removal
# checks on the asynchronous reset pins are left to the post-layout report
sta::set_recovery_removal_checks_enabled 0

set report_dir $::env(CT_SYN_REPORTS)

# unit and sub-unit of a flat instance name, taken from its first two levels;
# the index of a generate loop is dropped so that all ports of a kind add up
proc name_levels {name} {
  set levels {}
  set rest $name
  while {[llength $levels] < 2 &&
    [regexp {^([A-Za-z_][A-Za-z0-9_]*)(?:\\?\[[0-9]+\\?\])?[./](.*)$} $rest -> level rest]} {
    lappend levels $level
  }
  return $levels
}

proc unit_of {name} {
  set levels [name_levels $name]
  if {[llength $levels] == 0} {
    return top
  }
  return [lindex $levels 0]
}

proc sub_unit_of {name} {
  set levels [name_levels $name]
  if {[llength $levels] == 0} {
    return top
  }
  if {[llength $levels] == 1} {
    return "[lindex $levels 0] (own)"
  }
  return [join $levels /]
}

proc add_count {dict_name key count flops area} {
  upvar $dict_name table
  if {![dict exists $table $key]} {
    dict set table $key [list 0 0 0.0]
  }
  lassign [dict get $table $key] old_count old_flops old_area
  dict set table $key [list [expr {$old_count + $count}] [expr {$old_flops + $flops}] \
    [expr {$old_area + $area}]]
}

proc min_slack {dict_name key slack} {
  upvar $dict_name table
  if {$slack eq "" || $slack eq "INF"} {
    return
  }
  if {![dict exists $table $key] || $slack < [dict get $table $key]} {
    dict set table $key $slack
  }
}

# cells, flip-flops, macros and area per unit and sub-unit
set ref_area [dict create]
set unit_cells [dict create]
set sub_cells [dict create]
set leaf_count 0
set macro_cells {}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {![dict exists $ref_area $ref]} {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    dict set ref_area $ref [expr {$lib_cell eq "" ? -1.0 : [get_property $lib_cell area]}]
  }
  set area [dict get $ref_area $ref]
  if {$area < 0} {
    continue
  }
  incr leaf_count
  set name [get_full_name $cell]
  set flop [string match "*DFF*" $ref]
  if {[string match "fakeram*" $ref]} {
    lappend macro_cells $cell
  }
  add_count unit_cells [unit_of $name] 1 $flop $area
  add_count sub_cells [sub_unit_of $name] 1 $flop $area
}

# timing endpoints: flip-flop data pins, macro inputs and output ports
set unit_endpoints [dict create]
set unit_slack [dict create]
set sub_slack [dict create]
set endpoint_pins [all_registers -data_pins]
foreach cell $macro_cells {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {![string match "*/clk" [get_full_name $pin]]} {
      lappend endpoint_pins $pin
    }
  }
}
foreach pin $endpoint_pins {
  regsub {/[^/]*$} [get_full_name $pin] {} name
  set unit [unit_of $name]
  dict lappend unit_endpoints $unit $pin
  set slack [get_property $pin slack_max]
  min_slack unit_slack $unit $slack
  min_slack sub_slack [sub_unit_of $name] $slack
}
foreach port [all_outputs] {
  dict lappend unit_endpoints outputs $port
  min_slack unit_slack outputs [get_property $port slack_max]
}

proc slack_text {table key} {
  if {![dict exists $table $key]} {
    return "-"
  }
  return [format "%.0f" [dict get $table $key]]
}

sta::redirect_file_begin $report_dir/sta_pre_units.txt
puts [format "%-28s %10s %10s %14s %12s" unit cells flops "area (um2)" "slack (ps)"]
set total [list 0 0 0.0]
foreach unit [lsort [dict keys $unit_cells]] {
  lassign [dict get $unit_cells $unit] count flops area
  puts [format "%-28s %10d %10d %14.1f %12s" $unit $count $flops $area \
    [slack_text $unit_slack $unit]]
  lassign $total total_count total_flops total_area
  set total [list [expr {$total_count + $count}] [expr {$total_flops + $flops}] \
    [expr {$total_area + $area}]]
}
puts [format "%-28s %10s %10s %14s %12s" outputs - - - [slack_text $unit_slack outputs]]
puts [format "%-28s %10d %10d %14.1f" total {*}$total]
lassign $total total_count total_flops total_area
puts ""
puts [format "%-40s %10s %10s %14s %12s" sub-unit cells flops "area (um2)" "slack (ps)"]
foreach sub [lsort [dict keys $sub_cells]] {
  lassign [dict get $sub_cells $sub] count flops area
  puts [format "%-40s %10d %10d %14.1f %12s" $sub $count $flops $area \
    [slack_text $sub_slack $sub]]
}
puts "macros: [llength $macro_cells]"
sta::redirect_file_end

# summary
sta::redirect_file_begin $report_dir/sta_pre_summary.txt
report_worst_slack -max
report_worst_slack -min
report_tns -max
puts "instances: $leaf_count"
puts [format "area: %.1f um2" $total_area]
check_setup -unconstrained_endpoints -loops -no_clock
sta::redirect_file_end

sta::redirect_file_begin $report_dir/sta_pre_checks.txt
check_setup -verbose -unconstrained_endpoints -loops -no_clock
sta::redirect_file_end

# worst paths per unit
dict for {unit pins} $unit_endpoints {
  sta::redirect_file_begin $report_dir/sta_pre_unit_$unit.txt
  report_checks -path_delay max -to $pins -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout} -digits 0
  sta::redirect_file_end
}

sta::redirect_file_begin $report_dir/sta_pre_worst.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 0
sta::redirect_file_end

sta::redirect_file_begin $report_dir/sta_pre_endpoints.txt
report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 \
  -format end
sta::redirect_file_end
