# Cuts the children named in WZ_CUT_MODULES out of the layout top in the
# flow's canonicalize step, each of their instances becoming ports of the top.
set top $::env(DESIGN_NAME)
set patterns {}
foreach module $::env(WZ_CUT_MODULES) {
  lappend patterns $module $module\$*
}

# The children are kept whole through the flattening, so that each is one
# instance in the top.
setattr -mod -set keep_hierarchy 1 {*}$patterns
flatten
set cells {}
foreach pattern $patterns {
  lappend cells $top/t:$pattern
}
if {[string trim [tee -q -s result.string select -list {*}$cells]] eq ""} {
  error "no instance of $::env(WZ_CUT_MODULES) in $top"
}

proc top_ports {top} {
  split [string trim [tee -q -s result.string select -list $top/x:*]] "\n"
}

set before [top_ports $top]
expose -evert -sep __ {*}$cells

# Names with brackets and dots become plain identifiers. The children's
# clock and reset stay inside, because as ports they would be clock and reset
# feedthroughs timed as data against the port budgets.
set after [top_ports $top]
yosys cd $top
foreach port $after {
  if {[lsearch -exact $before $port] >= 0} {
    continue
  }
  set name [string range $port [expr {[string length $top] + 1}] end]
  set plain [regsub -all {[^A-Za-z0-9_]+} $name _]
  if {$plain ne $name} {
    yosys rename $name $plain
  }
  if {[regexp {__(clk_i|rst_ni)$} $plain]} {
    yosys delete -port w:$plain
  }
}
yosys cd ..
