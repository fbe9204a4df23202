proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synthesis needs $name in the environment"
  }
  return $::env($name)
}

proc setting_or_empty {name} {
  return [expr {[info exists ::env($name)] ? $::env($name) : ""}]
}

# Sources and include folders of a file list, one word a line
proc read_file_list {path} {
  set files {}
  set includes {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        lappend includes {*}[lrange [split $word +] 2 end]
      } elseif {[string match -I* $word]} {
        lappend includes [string range $word 2 end]
      } else {
        lappend files $word
      }
    }
  }
  close $handle
  return [list $files $includes]
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

# LIBRARIES
# The standard cells come first, because the first library sets the units.
read_liberty -dont_use [setting SYNTH_DONT_USE] {*}[setting SYNTH_LIBS] {*}[setting SYNTH_MACRO_LIBS]
read_lef {*}[setting SYNTH_LEFS]
set_thread_count [setting SYNTH_THREADS]

# DESIGN
lassign [read_file_list [setting SYNTH_FILE_LIST]] files includes
set read_options {}
foreach folder [concat $includes [setting SYNTH_INCLUDES]] {
  lappend read_options -include $folder
}
foreach define [setting_or_empty SYNTH_DEFINES] {
  lappend read_options -define $define
}
foreach parameter [setting_or_empty SYNTH_PARAMETERS] {
  lappend read_options -parameter $parameter
}
read_rtl -top $top {*}$read_options {*}$files
set_reset_inputs [setting SYNTH_RESETS]
set_design_rules -same_polarity

# CONSTRAINTS
read_sdc [setting SYNTH_SDC]

# REFERENCE AND STAGES
# The reference of the RTL and the inner stages of synthesis are written for
# the equivalence check of a layout, when SYNTH_STAGES names their folder.
set synthesize_options {}
set stages [setting_or_empty SYNTH_STAGES]
if {$stages ne ""} {
  file mkdir $stages
  write_reference -findings $out/reference.found $out/reference.v
  lappend synthesize_options -stages $stages
}

synthesize -effort [setting SYNTH_EFFORT] {*}$synthesize_options

# REPORTS
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_checks -path_count [setting SYNTH_PATHS] > $out/paths.rpt
report_checks -path_count 20 -format end > $out/endpoints.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# PATHS BY UNIT
# A name in a report loses the cell and pin suffix that synthesis gives a
# register, so that it reads as the register of the RTL.
proc plain_name {name} {
  regsub {\$[^/]*/[A-Za-z0-9_]+$} $name {} name
  return $name
}

proc json_string {text} {
  return "\"[string map {\\ \\\\ \" \\\"} $text]\""
}

proc json_path {slack from to} {
  return "\{\"slack_ps\": [format %.1f $slack], \"from\": [json_string [plain_name $from]], \"to\": [json_string [plain_name $to]]\}"
}

# Endpoints of one report in the one-line format, each as a JSON path. A line
# that does not read as an endpoint stops the run.
proc endpoint_paths {path} {
  set paths {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    if {$line eq "" || $line eq "no path is named"} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> to slack from]} {
      error "cannot read the endpoint line '$line' in $path"
    }
    lappend paths [json_path $slack $from $to]
  }
  close $handle
  return $paths
}

# Registers by name, without the macros
set register_names [dict create]
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    dict set register_names [get_full_name $cell] 1
  }
}

set unit_paths [setting SYNTH_UNIT_PATHS]
set units {}
set unit_registers {}
foreach pair [concat [setting_or_empty SYNTH_UNITS] outputs=] {
  lassign [split $pair =] unit pattern
  set report $out/unit_$unit.rpt
  set ends [expr {$unit eq "outputs" ? [all_outputs] : [get_cells $pattern]}]
  report_checks -path_count $unit_paths -format end -to $ends > $report
  report_checks -path_count 1 -to $ends > $out/unit_${unit}_worst.rpt
  lappend units "    [json_string $unit]: \[\n      [join [endpoint_paths $report] ",\n      "]\n    \]"
  if {$unit ne "outputs"} {
    set count 0
    foreach cell $ends {
      if {[dict exists $register_names [get_full_name $cell]]} {
        incr count
      }
    }
    lappend unit_registers "[json_string $unit]: $count"
  }
}

# SUMMARY
# The estimate includes the buffering and clock tree that layout adds, while
# worst_slack times ideal clocks with fan-out wires. Both are kept. Modules
# built apart have sections of their own in the estimate, timed against port
# budgets, so only the section of the top counts.
set estimate_slack null
set estimate_paths {}
set section {}
set module ""
set handle [open $out/estimate.rpt]
foreach line [split [read $handle] "\n"] {
  regexp {^Module (\S+):} $line -> module
  if {$module ne $top} {
    continue
  }
  lappend section $line
  if {[string match "Path from *" $line]} {
    if {![regexp {^Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$} $line -> from to slack]} {
      error "cannot read the estimate line '$line'"
    }
    lappend estimate_paths [json_path $slack $from $to]
    if {$estimate_slack eq "null" || $slack < $estimate_slack} {
      set estimate_slack $slack
    }
  }
}
close $handle
set handle [open $out/estimate_top.rpt w]
puts $handle [join $section "\n"]
close $handle

set macros {}
set macro_count 0
foreach macro [setting SYNTH_MACROS] {
  set count [llength [get_cells -filter "ref_name == $macro" *]]
  lappend macros "\"$macro\": $count"
  incr macro_count $count
}

set handle [open $out/summary.json w]
puts $handle "\{"
puts $handle "  \"top\": \"$top\","
puts $handle "  \"cells\": [llength [get_cells *]],"
puts $handle "  \"registers\": [expr {[llength [all_registers]] - $macro_count}],"
puts $handle "  \"unit_registers\": \{[join $unit_registers {, }]\},"
puts $handle "  \"macros\": \{[join $macros {, }]\},"
puts $handle "  \"setup_slack_estimate_ps\": $estimate_slack,"
puts $handle "  \"setup_slack_ideal_ps\": [format %.1f [worst_slack -max]],"
puts $handle "  \"estimate_paths\": \[\n    [join $estimate_paths ",\n    "]\n  \],"
puts $handle "  \"unit_paths\": \{\n[join $units ",\n"]\n  \},"
puts $handle "  \"reports\": \{\"paths\": \"$out/paths.rpt\", \"estimate\": \"$out/estimate_top.rpt\", \"endpoints\": \"$out/endpoints.rpt\"\}"
puts $handle "\}"
close $handle
