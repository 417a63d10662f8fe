# Synthesis of one top

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Read a file list of sources, include folders and nested lists
proc read_file_list {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      lappend words $word
    }
  }
  set sources {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      lappend sources {*}[read_file_list [lindex $words $index]]
    } elseif {[string match +incdir+* $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} {
          read_rtl -include $folder
        }
      }
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# Write at_risk.txt: every estimated path under the mark, and every endpoint
# that misses the clock by the ideal timing. report_estimate shows at most four
# paths of each kind, so a kind whose four are all under the mark may hide
# more, and the file says so.
proc list_at_risk {out mark shown} {
  set handle [open $out/estimate.txt]
  set text [read $handle]
  close $handle
  set kinds [dict create]
  set listed 0
  set risky {}
  foreach line [split $text "\n"] {
    if {![string match {Path from *} $line]} {
      continue
    }
    set pattern {^Path from (\S+) to (\S+): starts at [-0-9.]+, arrives at [-0-9.]+, is needed at [-0-9.]+, slack ([-0-9.]+)$}
    if {![regexp $pattern $line -> from to slack]} {
      error "at_risk: unparsed line of estimate.txt: $line"
    }
    incr listed
    set kind "[expr {[string match */* $from] ? {register} : {port}}] to [expr {[string match */* $to] ? {register} : {port}}]"
    dict lappend kinds $kind $slack
    if {$slack < $mark} {
      lappend risky [format {%10.3f  %-20s  %s -> %s} $slack $kind $from $to]
    }
  }
  if {$listed == 0} {
    error "at_risk: estimate.txt lists no path"
  }

  # Flag a kind whose shown paths are all under the mark
  set cut {}
  dict for {kind slacks} $kinds {
    if {[llength $slacks] >= $shown && [lindex [lsort -real $slacks] end] < $mark} {
      lappend cut $kind
    }
  }

  set handle [open $out/at_risk.txt w]
  puts $handle "Estimated paths under the mark of $mark ps (slack of estimate.txt)"
  if {[llength $risky] == 0} {
    puts $handle "  none of the $listed shown"
  }
  foreach entry $risky {
    puts $handle $entry
  }
  foreach kind $cut {
    puts $handle "  $kind: all $shown shown are under the mark, so more may be hidden"
  }
  puts $handle ""
  puts $handle "Endpoints that miss the clock by the ideal timing"
  close $handle
  report_checks -slack_max 0 -format end -path_count 1000000 >> $out/at_risk.txt
  puts "at_risk: [llength $risky] estimated paths under $mark ps, lists cut off: [llength $cut] (see $out/at_risk.txt)"
  foreach entry $risky {
    puts "at_risk: $entry"
  }
}

set top [env_or SYNTH_TOP hl_tdc]
set out [env_or SYNTH_OUT build/synth]

# Read libraries
foreach library [env_or SYNTH_LIBS {}] {
  puts "reading $library"
  read_liberty $library
}
foreach pattern [env_or SYNTH_DONT_USE {}] {
  set_dont_use -quiet $pattern
}
set_thread_count [env_or SYNTH_THREADS 1]

# Read the design
set sources [read_file_list [env_or SYNTH_FILES rtl/hl_tdc.f]]
foreach parameter [env_or SYNTH_PARAMS {}] {
  read_rtl -parameter $parameter
}
read_rtl -top $top {*}$sources

# Copy the registers that drive many macro pins, so that no copy drives more than 16.
# Copies of registers without a reset are allowed, because the write port's data
# and address registers have none and only the reset write enable qualifies them.
if {[llength [env_or SYNTH_COPIES {}]] > 0} {
  set_register_policy -unreset free
}
foreach pattern [env_or SYNTH_COPIES {}] {
  set_register_copies -max_fanout 16 $pattern
}

# Keep register polarity so that equivalence checks can pair registers
set_design_rules -same_polarity

read_sdc [env_or SYNTH_SDC syn/hl_tdc.sdc]

# Buffer every net past the fan-out limit, so the ideal timing sees the trees
# that layout builds and not one gate driving every load
set fanout_limit [env_or SYNTH_MAX_FANOUT 0]
if {$fanout_limit > 0} {
  set_max_fanout $fanout_limit [current_design]
}

# Aim every path at 95% of the period, so the layout keeps a margin past the estimate
set_layout_estimate -figures {aim 0.95}

# Build and report, with the inner stages kept for the equivalence checker where asked
set stages [env_or SYNTH_STAGES {}]
if {$stages ne ""} {
  file mkdir $stages
  synthesize -stages $stages
} else {
  synthesize
}

# Write the checker's hints beside the stages. Their copies folder holds the
# netlist without register copies, which the equivalence check proves in two steps.
if {$stages ne "" && [llength [env_or SYNTH_COPIES {}]] > 0} {
  write_hints [file dirname $stages]/hints
}
report_results > $out/results.txt
report_cell_usage > $out/area.txt
report_design_area >> $out/area.txt
report_checks -path_count 20 > $out/worst_paths.txt
set estimate_paths 4
report_estimate -path_count $estimate_paths > $out/estimate.txt
write_netlist $out/$top.v
list_at_risk $out [env_or SYNTH_MARK 60] $estimate_paths
puts "reports in $out"
