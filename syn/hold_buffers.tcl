# Hold buffers of the clock-tree step on the worst min path of each endpoint
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb 4_cts.sdc
estimate_parasitics -placement

# PIN KINDS
source [file join [file dirname [info script]] hold_kinds.tcl]

# HOLD BUFFERS
# Hold repair names its buffers hold<n>, which is what is counted here.
set buffers 0
foreach instance [[ord::get_db_block] getInsts] {
  if {[string match hold* [$instance getName]]} {
    incr buffers
  }
}

set report_file $::env(REPORTS_DIR)/hold_buffers.rpt
if {[env_var_exists_and_non_empty HOLD_BUFFERS_FILE]} {
  set report_file $::env(HOLD_BUFFERS_FILE)
}
set report [open $report_file w]
puts $report "hold buffers $buffers"

# PATH KINDS PER BUFFER
# A buffer shared by worst paths of several kinds is counted once, under the
# kinds joined by a plus sign.
foreach corner $::env(CORNERS) {
  array unset kinds
  foreach end [find_timing_paths -path_delay min -corner $corner -group_path_count 1000000 \
                 -endpoint_path_count 1] {
    set kind "[hold_end_kind [$end pin]] from [hold_start_kind [[[$end path] start_path] pin]]"
    foreach pin [[$end path] pins] {
      if {[get_property $pin is_port]} {
        continue
      }
      set name [get_full_name [get_cells -of_objects $pin]]
      if {[string match hold* $name] && [get_property $pin direction] eq "output"} {
        lappend kinds($name) $kind
      }
    }
  }

  array unset count
  foreach name [array names kinds] {
    incr count([join [lsort -unique $kinds($name)] " + "])
  }
  puts $report ""
  puts $report [format "corner %s hold buffers on a worst min path %d of %d" $corner \
    [array size kinds] $buffers]
  foreach key [lsort [array names count]] {
    puts $report [format "  %6d  %s" $count($key) $key]
  }
}
close $report
