# Hold paths of a placed layout after clock-tree synthesis, before hold repair
source $::env(SCRIPTS_DIR)/load.tcl
erase_non_stage_variables cts
load_design 3_place.odb 3_place.sdc
source_step_tcl PRE CTS

# CLOCK TREE
repair_clock_inverters

set cts_args [list -sink_clustering_enable -repair_clock_nets]
append_env_var cts_args CTS_BUF_DISTANCE -distance_between_buffers 1
append_env_var cts_args CTS_CLUSTER_SIZE -sink_clustering_size 1
append_env_var cts_args CTS_CLUSTER_DIAMETER -sink_clustering_max_diameter 1
append_env_var cts_args CTS_BUF_LIST -buf_list 1
append_env_var cts_args CTS_LIB_NAME -library 1
if {[env_var_exists_and_non_empty CTS_ARGS]} {
  set cts_args $::env(CTS_ARGS)
}
set_dont_use $::env(DONT_USE_CELLS)
clock_tree_synthesis {*}$cts_args
set_propagated_clock [all_clocks]

estimate_parasitics -placement
set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
estimate_parasitics -placement

# PORT CLOCK
wz_reference_tree

# PIN KINDS
source [file join [file dirname [info script]] hold_kinds.tcl]

proc hold_ps {time} {
  format %.1f [sta::time_sta_ui $time]
}

# ENDPOINTS BY KIND
set margin $::env(HOLD_SLACK_MARGIN)
set report_file $::env(REPORTS_DIR)/hold_paths.rpt
if {[env_var_exists_and_non_empty HOLD_PATHS_FILE]} {
  set report_file $::env(HOLD_PATHS_FILE)
}
set port_clock [open $::env(WZ_PORT_CLOCK_FILE)]
set report [open $report_file w]
puts $report "port clock: [join [split [string trim [read $port_clock]] \n] {, }]"
close $port_clock

foreach corner $::env(CORNERS) {
  puts $report ""
  puts $report [format "corner %s worst hold %.1f ps" $corner [sta::worst_slack -min -corner $corner]]

  array unset count
  array unset capture
  array unset macro
  set ranked {}
  foreach end [find_timing_paths -path_delay min -corner $corner -group_path_count 1000000 \
                 -endpoint_path_count 1] {
    set slack [sta::time_sta_ui [$end slack]]
    set end_kind [hold_end_kind [$end pin]]
    set clock_path [$end target_clk_path]
    if {$clock_path ne "NULL"} {
      set arrival [sta::time_sta_ui [$clock_path arrival]]
      if {![info exists capture($end_kind)]} {
        set capture($end_kind) [list $arrival $arrival]
      }
      lassign $capture($end_kind) earliest latest
      set capture($end_kind) [list [expr {min($earliest, $arrival)}] [expr {max($latest, $arrival)}]]
      if {[string match macro* $end_kind]} {
        set name [get_full_name [get_cells -of_objects [$end pin]]]
        if {![info exists macro($name)]} {
          set macro($name) [list $arrival $slack 0]
        }
        lassign $macro($name) latest worst_slack under_margin
        if {$slack < $margin} {
          incr under_margin
        }
        set macro($name) [list [expr {max($latest, $arrival)}] [expr {min($worst_slack, $slack)}] \
          $under_margin]
      }
    }
    if {$slack >= $margin} {
      continue
    }
    lappend ranked [list $slack $end]
    set key "$end_kind|[hold_start_kind [[[$end path] start_path] pin]]"
    if {![info exists count($key)]} {
      set count($key) [list 0 0 0 $slack]
    }
    lset count($key) 3 [expr {min([lindex $count($key) 3], $slack)}]
    lset count($key) 0 [expr {[lindex $count($key) 0] + 1}]
    if {$slack < 0} {
      lset count($key) 1 [expr {[lindex $count($key) 1] + 1}]
    }
    # Counted again without the Liberty hold time of the macro, a flat 50 ps
    # in the platform's placeholder models
    if {[string match macro* $end_kind]} {
      set slack [expr {$slack + [sta::time_sta_ui [$end margin]]}]
    }
    if {$slack < 0} {
      lset count($key) 2 [expr {[lindex $count($key) 2] + 1}]
    }
  }
  set ranked [lrange [lsort -real -index 0 $ranked] 0 9]

  set under_margin 0
  set under_zero 0
  foreach key [array names count] {
    incr under_margin [lindex $count($key) 0]
    incr under_zero [lindex $count($key) 1]
  }
  puts $report [format "endpoints under %s ps %d, under 0 ps %d" $margin $under_margin $under_zero]
  puts $report [format "  %-20s %-14s %6s %6s %12s %8s" endpoint startpoint "<$margin" "<0" \
    "<0 no macro" "worst"]
  foreach key [lsort [array names count]] {
    lassign [split $key |] end_kind start_kind
    puts $report [format "  %-20s %-14s %6d %6d %12d %8.1f" $end_kind $start_kind {*}$count($key)]
  }

  # CAPTURE CLOCK
  puts $report "  capture clock arrival over every timed endpoint, earliest and latest in ps"
  foreach end_kind [lsort [array names capture]] {
    puts $report [format "  %-20s %7.1f %7.1f" $end_kind {*}$capture($end_kind)]
  }

  # MACROS
  puts $report "  macros: latest capture clock, worst hold slack, endpoints under $margin ps"
  foreach name [lsort [array names macro]] {
    puts $report [format "  %-60s %7.1f %7.1f %4d" $name {*}$macro($name)]
  }

  # TEN WORST
  # The skew of STA includes the hold uncertainty and the reconvergence
  # credit, and from an input port it has no launch latency, which is in the
  # input delay. Path ends are freed by the next search, so their pins are kept.
  puts $report "  ten worst: slack, skew, capture clock, hold time, start, end (ps)"
  set worst($corner) {}
  foreach entry $ranked {
    set end [lindex $entry 1]
    lappend worst($corner) [$end pin]
    set start [[[$end path] start_path] pin]
    puts $report [format "  %7s %7s %7s %7s  %s (%s) -> %s (%s)" [hold_ps [$end slack]] \
      [hold_ps [$end clk_skew]] [hold_ps [[$end target_clk_path] arrival]] [hold_ps [$end margin]] \
      [get_full_name $start] [hold_start_kind $start] [get_full_name [$end pin]] [hold_end_kind [$end pin]]]
  }
}
close $report

# FULL PATHS
foreach corner $::env(CORNERS) {
  foreach pin $worst($corner) {
    report_checks -path_delay min -corner $corner -to $pin \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $report_file
  }
}
