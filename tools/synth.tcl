# Settings come from the environment, set by synth.mk from syn/config.mk
proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synthesis setting $name is not set"
  }
  return [string trim $::env($name)]
}

# A setting that may be empty, such as the kept units of a unit run
proc optional_setting {name} {
  if {![info exists ::env($name)]} {
    error "synthesis setting $name is not set"
  }
  return [string trim $::env($name)]
}

# FILE LISTS
# The lists of rtl/ hold files, nested lists, include folders and top
# parameters, one a line.
proc read_file_list {path files_var incdirs_var params_var} {
  upvar $files_var files $incdirs_var incdirs $params_var params
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    set words [regexp -all -inline {\S+} $line]
    set index 0
    while {$index < [llength $words]} {
      set word [lindex $words $index]
      if {$word eq "-f" || $word eq "-F"} {
        incr index
        read_file_list [lindex $words $index] files incdirs params
      } elseif {[string match "+incdir+*" $word]} {
        foreach folder [split [string range $word 8 end] "+"] {
          if {$folder ne ""} { lappend incdirs $folder }
        }
      } elseif {[string match "-G*" $word]} {
        lappend params [string range $word 2 end]
      } elseif {[string match "-*" $word] || [string match "+*" $word]} {
        error "file list $path: option $word is not understood"
      } else {
        lappend files $word
      }
      incr index
    }
  }
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
set raw [file join $out raw]
file mkdir $raw

set_thread_count [setting SYNTH_THREADS]

# LIBRARIES
# The macro libraries are read last, so the cell libraries set the units.
foreach lib [setting SYNTH_LIB_FILES] { read_liberty $lib }
foreach lib [setting SYNTH_MACRO_LIB_FILES] { read_liberty $lib }
set_dont_use [setting SYNTH_DONT_USE]
read_lef [setting SYNTH_LEF_FILES]
if {[info exists ::env(SYNTH_RC_FILE)] && $::env(SYNTH_RC_FILE) ne ""} {
  flow_source $::env(SYNTH_RC_FILE)
}

# SOURCES
set files {}
set incdirs {}
set params {}
read_file_list [setting SYNTH_FILELIST] files incdirs params
foreach param [optional_setting SYNTH_PARAMS] { lappend params $param }
set options [list -top $top]
foreach folder $incdirs { lappend options -include $folder }
foreach param $params { lappend options -parameter $param }
read_rtl {*}$options {*}$files

# One kept module per unit, so that area and paths can be told by unit. A
# unit run keeps none and tells its paths by the first instance name.
set units [optional_setting SYNTH_UNITS]
if {[llength $units] > 0} {
  set_keep_hierarchy {*}$units
}
set_design_rules -same_polarity -keep_macros

# A layout run keeps registers that are constant or equal to others, so that
# the netlist proved against the RTL holds the RTL's registers.
set layout [expr {[info exists ::env(SYNTH_LAYOUT)] ? [string trim $::env(SYNTH_LAYOUT)] : ""}]
if {$layout ni {"" 0 1}} {
  error "SYNTH_LAYOUT is '$layout', not 1, 0 or empty"
}
set layout [expr {$layout eq "1"}]
if {$layout} {
  set_register_policy keep
  set_keep_registers
}

# Buffer trees are built here rather than left to placement, so that the
# paths of the netlist carry the load of every wide fan-out.
set_layout_estimate -figures {hand_over 0}

read_sdc [setting SYNTH_SDC]

# LAYOUT RUN
# The stages guide the equivalence checker, and the design's own file list
# lets the reference be read with exactly the files and parameters used here.
if {$layout} {
  set stages [file join $out stages]
  synthesize -effort [setting SYNTH_EFFORT] -stages $stages
  set channel [open [file join $out design.f] w]
  foreach folder $incdirs { puts $channel "-I $folder" }
  foreach param $params { puts $channel "-G $param" }
  foreach file $files { puts $channel $file }
  close $channel
} else {
  synthesize -effort [setting SYNTH_EFFORT]
}

# REPORTS
report_results > [file join $raw results.txt]
report_worst_slack -max -digits 1 > [file join $raw worst_slack.txt]
report_tns -max -digits 1 > [file join $raw tns.txt]
report_checks -path_count [setting SYNTH_PATH_COUNT] -format end -digits 1 > [file join $raw endpoints.txt]

# The worst endpoints of each unit, with their full paths
proc unit_of {pin} {
  global units
  set slash [string first "/" $pin]
  if {$slash < 0} { return "top" }
  if {[llength $units] == 0} {
    set dot [string first "." $pin]
    if {$dot < 0 || $dot > $slash} { return "top" }
    return [string range $pin 0 [expr {$dot - 1}]]
  }
  return [string range $pin 0 [expr {$slash - 1}]]
}
set channel [open [file join $raw endpoints.txt] r]
set endpoint_lines [split [read $channel] "\n"]
close $channel
array set taken {}
array set seen {}
set port_patterns {}
set pin_patterns {}
foreach line $endpoint_lines {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> pin slack start]} { continue }
  set unit [unit_of $pin]
  # One path per register or bus of each unit, not one per bit
  set inside [expr {$unit eq "top" ? $pin : [string range $pin [string length $unit] end]}]
  regsub -all {\[[0-9]+\]} $inside {[*]} bus
  set bus "$unit$bus"
  if {[info exists seen($bus)]} { continue }
  set seen($bus) 1
  if {![info exists taken($unit)]} { set taken($unit) 0 }
  if {$taken($unit) >= [setting SYNTH_UNIT_PATHS]} { continue }
  incr taken($unit)
  set pattern [string map {[ \\[ ] \\] * \\* ? \\?} $pin]
  if {[string first "/" $pin] < 0} {
    lappend port_patterns $pattern
  } else {
    lappend pin_patterns $pattern
  }
}
set ends {}
if {[llength $port_patterns] > 0} { set ends [concat $ends [get_ports $port_patterns]] }
if {[llength $pin_patterns] > 0} { set ends [concat $ends [get_pins $pin_patterns]] }
if {[llength $ends] != [llength $port_patterns] + [llength $pin_patterns]} {
  error "[llength $ends] of [expr {[llength $port_patterns] + [llength $pin_patterns]}] endpoints found again"
}
report_checks -to $ends -path_count [llength $ends] -digits 1 > [file join $raw unit_paths.txt]

report_cell_usage > [file join $raw cell_usage.txt]
report_memories > [file join $raw memories.txt]
report_estimate > [file join $raw estimate.txt]
write_netlist [file join $out netlist.v]
