# gatesyn script of make synth, driven by the SYN_* variables that the Makefile exports

proc setting {name} {
  global env
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    error "synth: $name is not set"
  }
  return [string trim $env($name)]
}

proc need_file {path} {
  if {![file isfile $path]} {
    error "synth: $path is missing"
  }
  return $path
}

# file lists, one path a line, with nested -f
proc list_files {list_file} {
  set files {}
  set channel [open [need_file $list_file] r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[list_files $nested]
    } elseif {[string match "-*" $line] || [string match "+*" $line]} {
      error "synth: $list_file: option not understood: $line"
    } else {
      lappend files [need_file $line]
    }
  }
  close $channel
  return $files
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
file mkdir $out

# libraries: standard cells first, since the first sets the units
foreach lib [setting SYN_LIBS] {
  read_liberty [need_file $lib]
}
set macros {}
foreach lib [setting SYN_MACRO_LIBS] {
  read_liberty [need_file $lib]
  lappend macros [file rootname [file tail $lib]]
}
foreach lef [setting SYN_LEFS] {
  read_lef [need_file $lef]
}
set_dont_use [setting SYN_DONT_USE]

# Wide nets into register data pins are buffered here rather than left to layout, so that the
# timing reports see them as layout will build them.
set_layout_estimate -figures {pin_trees 8}
set_thread_count [setting SYN_THREADS]

# design
set rtl_options [list -top $top]
foreach define [setting SYN_DEFINES] {
  lappend rtl_options -define $define
}
if {[info exists env(SYN_PARAMS)]} {
  foreach parameter $env(SYN_PARAMS) {
    lappend rtl_options -parameter $parameter
  }
}
set sources {}
foreach list_file [setting SYN_LISTS] {
  lappend sources {*}[list_files $list_file]
}
read_rtl {*}$rtl_options {*}$sources
read_sdc [need_file [setting SYN_SDC]]

synthesize
write_netlist $out/$top.v

# reports
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt
report_checks -path_count 200 > $out/paths.txt

# summary
# Every figure is read back from the tool, and a missing or unreadable one ends the run with an
# error, so that make synth fails rather than report a partial result.
proc read_text {path} {
  set channel [open [need_file $path] r]
  set text [read $channel]
  close $channel
  return $text
}

set worst [worst_slack -max]
if {$worst >= 1e29} {
  error "synth: no path was timed"
}
set total [total_negative_slack -max]

# The estimate adds the clock tree, port buffers and wires of a rough placement, so it is the
# figure that layout is closer to. Its worst path is the lowest slack of report_estimate.
set estimate ""
foreach {- slack} [regexp -all -line -inline {^Path from .*, slack (-?[0-9.]+)$} \
    [read_text $out/estimate.txt]] {
  if {$estimate eq "" || $slack < $estimate} {
    set estimate $slack
  }
}
if {$estimate eq ""} {
  error "synth: report_estimate names no path"
}

set cells 0
set macro_count 0
array set per_macro {}
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macro_count
    set ref [get_property $cell ref_name]
    if {[lsearch -exact $macros $ref] < 0} {
      error "synth: macro $ref has no library of its own"
    }
    if {![info exists per_macro($ref)]} {
      set per_macro($ref) 0
    }
    incr per_macro($ref)
  } else {
    incr cells
  }
}
if {$cells == 0 || $macro_count == 0} {
  error "synth: the netlist has $cells cells and $macro_count macros"
}

set summary [open $out/summary.txt w]
puts $summary [format "%-36s %.1f" "clock period (ps)" [get_property [get_clocks *] period]]
puts $summary [format "%-36s %.1f" "worst setup slack, ideal clock (ps)" $worst]
puts $summary [format "%-36s %.1f" "total negative slack (ps)" $total]
puts $summary [format "%-36s %.1f" "worst setup slack, estimate (ps)" $estimate]
puts $summary [format "%-36s %d" "standard cells" $cells]
puts $summary [format "%-36s %d" "macros" $macro_count]
foreach ref [lsort [array names per_macro]] {
  puts $summary [format "  %-34s %d" $ref $per_macro($ref)]
}

# worst path into each unit
proc path_fields {text} {
  set start ""
  set end ""
  set slack ""
  regexp -line {^Endpoint (\S+), slack (-?[0-9.]+)$} $text -> end slack
  regexp -line {^Startpoint (\S+),} $text -> start
  if {$start eq "" || $end eq "" || $slack eq ""} {
    error "synth: path report not understood:\n$text"
  }
  return [list $start $end $slack]
}

puts $summary ""
puts $summary [format "%-10s %10s  %s" unit "slack (ps)" "start -> end"]
foreach unit [setting SYN_UNITS] {
  set report_file $out/unit_$unit.txt
  report_checks -to [get_cells $unit.*] -path_count 20 > $report_file
  lassign [path_fields [read_text $report_file]] start end slack
  puts $summary [format "%-10s %10.1f  %s -> %s" $unit $slack $start $end]
}
close $summary

if {$worst < 0 || $estimate < 0} {
  puts "synth: the clock is missed"
  exit 1
}
