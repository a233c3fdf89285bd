source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# the reset tree is not buffered before placement, so recovery and removal
# checks on the asynchronous reset pins are left to the post-layout report
sta::set_recovery_removal_checks_enabled 0

set report_dir $::env(REPORTS_DIR)
set units {u_rst_sync u_time u_cfg g_rx u_classify u_stream_gates u_decide
  u_buffer u_queue_mgr g_tx u_stats}

# cells, flip-flops and area per unit, from the leaf cells under each unit's instances
set ref_area [dict create]
set unit_cells [dict create]
set unit_members [dict create]
set leaf_cells {}
foreach unit [concat $units top] {
  dict set unit_cells $unit [list 0 0 0.0]
  dict set unit_members $unit {}
}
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
  lappend leaf_cells $cell
  set owner top
  set name [get_full_name $cell]
  foreach unit $units {
    if {[string match "${unit}*" $name]} {
      set owner $unit
      break
    }
  }
  dict lappend unit_members $owner $cell
  lassign [dict get $unit_cells $owner] count flops unit_area
  incr count
  if {[string match "*DFF*" $ref]} {
    incr flops
  }
  dict set unit_cells $owner [list $count $flops [expr {$unit_area + $area}]]
}

sta::redirect_file_begin $report_dir/sta_pre_units.txt
puts [format "%-16s %10s %10s %14s" unit cells flops "area (um2)"]
set total [list 0 0 0.0]
foreach unit [concat $units top] {
  lassign [dict get $unit_cells $unit] count flops area
  puts [format "%-16s %10d %10d %14.1f" $unit $count $flops $area]
  lassign $total total_count total_flops total_area
  set total [list [expr {$total_count + $count}] [expr {$total_flops + $flops}] \
    [expr {$total_area + $area}]]
}
puts [format "%-16s %10d %10d %14.1f" total {*}$total]
sta::redirect_file_end

# summary
sta::redirect_file_begin $report_dir/sta_pre_summary.txt
report_worst_slack -max
report_worst_slack -min
report_tns -max
puts "instances: [llength $leaf_cells]"
report_design_area
puts "max slew violations: [sta::max_slew_violation_count]"
puts "max capacitance violations: [sta::max_capacitance_violation_count]"
check_setup -verbose -unconstrained_endpoints -loops -no_clock
sta::redirect_file_end

# worst paths per unit, grouped by endpoint
foreach unit $units {
  set endpoints [dict get $unit_members $unit]
  if {[llength $endpoints] == 0} {
    continue
  }
  sta::redirect_file_begin $report_dir/sta_pre_$unit.txt
  report_checks -path_delay max -to $endpoints -group_path_count 3 \
    -endpoint_path_count 1 -fields {fanout} -digits 0
  sta::redirect_file_end
}

sta::redirect_file_begin $report_dir/sta_pre_worst.txt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout} -digits 0
sta::redirect_file_end

sta::redirect_file_begin $report_dir/sta_pre_reg2reg.txt
report_checks -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 5 -endpoint_path_count 1 -fields {fanout} -digits 0
sta::redirect_file_end

sta::redirect_file_begin $report_dir/sta_pre_outputs.txt
report_checks -path_delay max -to [all_outputs] -group_path_count 3 \
  -endpoint_path_count 1 -fields {fanout} -digits 0
sta::redirect_file_end

sta::redirect_file_begin $report_dir/sta_pre_endpoints.txt
report_checks -path_delay max -group_path_count 500 -endpoint_path_count 1 \
  -format end
sta::redirect_file_end
