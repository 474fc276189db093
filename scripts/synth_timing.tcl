# Slow-corner timing of the synthesized netlist

foreach lib $::env(LR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(LR_NETLIST)
link_design $::env(LR_TOP)
read_sdc $::env(LR_SDC)

# time data pins only, because the reset tree is buffered only after placement
set_false_path -from [get_ports rst_n]
set sta_recovery_removal_checks_enabled 0

# report the worst paths and the totals
report_tns -digits 1
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1

# take the worst setup slack from the sorted endpoints
set count $::env(LR_PATHS)
set paths [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
  -sort_by_slack]
if {[llength $paths] == 0} {
  puts "timing: no constrained path"
  exit 1
}
puts [format "timing: worst setup slack %.1f ps" [get_property [lindex $paths 0] slack]]

# a unit run names its worst path and stops there
if {[info exists ::env(LR_UNIT)]} {
  set worst [lindex $paths 0]
  puts [format "timing: unit %-10s %9.1f ps  from %s to %s" $::env(LR_UNIT) [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
  exit 0
}

# group the worst endpoints by unit instance
set units [dict create]
set last ""
foreach path $paths {
  set pin [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  set last $slack
  set unit [lindex [split $pin "/."] 0]
  if {![string match u_* $unit]} {
    set unit "(top)"
  }
  if {![dict exists $units $unit]} {
    dict set units $unit [list $slack $pin]
  }
}
puts "timing: worst endpoint per unit among the $count worst endpoints"
dict for {unit entry} $units {
  puts [format "timing: unit %-10s %9.1f ps  %s" $unit [lindex $entry 0] [lindex $entry 1]]
}
if {$last ne ""} {
  puts [format "timing: units not listed have no endpoint below %.1f ps" $last]
}
