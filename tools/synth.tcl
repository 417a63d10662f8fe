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
report_estimate -path_count 4 > $out/estimate.txt
write_netlist $out/$top.v
puts "reports in $out"
