# Synthesis of the block with gatesyn, driven by tools.mk
#
# Words: output folder. The settings arrive in the environment:
# SYNTH_TOP, SYNTH_FILELIST, SYNTH_STD_LIBS, SYNTH_MACRO_LIBS, SYNTH_SDC,
# SYNTH_RESET, SYNTH_DONT_USE and SYNTH_THREADS, and optionally SYNTH_KEEP
# (modules kept apart), SYNTH_KEEP_IN_PLACE (1 to keep their ports as
# written, each built in its place), SYNTH_STAGES (a folder for the
# equivalence check's hints), SYNTH_WORDS (1 for the word-level dump) and
# SYNTH_PARAMETERS (NAME=VALUE words, of which the top takes those it has)
# and SYNTH_FIGURES (NAME VALUE words of set_layout_estimate).
# PORT_BUDGETS, read by the constraints, names a file outside syn/.

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
  return [string trim $::env($name)]
}

proc optional {name} {
  if {![info exists ::env($name)]} {
    return ""
  }
  return [string trim $::env($name)]
}

proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    lappend files $line
  }
  close $channel
  return $files
}

if {[llength $argv] != 1} {
  puts stderr "usage: gatesyn tools/synth.tcl OUTPUT_FOLDER"
  exit 1
}
set out [lindex $argv 0]
file mkdir $out

set top [setting SYNTH_TOP]
set_thread_count [setting SYNTH_THREADS]

# Standard cells first, because the first library sets the time unit (ps)
foreach lib [setting SYNTH_STD_LIBS] {
  read_liberty $lib
}
foreach lib [setting SYNTH_MACRO_LIBS] {
  read_liberty $lib
}
foreach pattern [setting SYNTH_DONT_USE] {
  set_dont_use $pattern
}

# Keep the units apart so that cells and multipliers can be counted per unit
set keep [optional SYNTH_KEEP]
if {$keep ne "" && [optional SYNTH_KEEP_IN_PLACE] eq "1"} {
  set_keep_hierarchy -in_place {*}$keep
} elseif {$keep ne ""} {
  set_keep_hierarchy {*}$keep
}
set_design_rules -same_polarity
set_reset_inputs [setting SYNTH_RESET]

# Layout estimate
set figures [optional SYNTH_FIGURES]
if {$figures ne ""} {
  set_layout_estimate -figures $figures
}

set sources [read_file_list [setting SYNTH_FILELIST]]

# gatesyn refuses a parameter that the top does not have, so each unit
# takes only its own from the one list
proc top_parameters {top sources} {
  foreach path $sources {
    if {![file isfile $path]} {
      continue
    }
    set channel [open $path r]
    set text [read $channel]
    close $channel
    if {[regexp -indices -line "^\\s*module\\s+$top\\M" $text found]} {
      set start [lindex $found 1]
      set header [string range $text $start [string first ");" $text $start]]
      return [regexp -all -inline {parameter\s+(?:\w+\s+)*([A-Z_][A-Z0-9_]*)\s*=} $header]
    }
  }
  error "synth.tcl: no source declares module $top"
}

set parameters {}
set wanted [optional SYNTH_PARAMETERS]
if {$wanted ne ""} {
  set declared {}
  foreach {match name} [top_parameters $top $sources] {
    lappend declared $name
  }
  foreach assignment $wanted {
    if {[lindex [split $assignment =] 0] in $declared} {
      lappend parameters -parameter $assignment
    }
  }
}

read_rtl -top $top {*}$parameters {*}$sources
# The constraints may read only below the folders they are allowed
set sdc_options {}
set budgets [optional PORT_BUDGETS]
if {$budgets ne ""} {
  lappend sdc_options -read_dir [file dirname [file normalize $budgets]]
}
read_sdc {*}$sdc_options [setting SYNTH_SDC]

# The word-level dump shows every multiply operator by module
set options {}
if {[optional SYNTH_WORDS] eq "1"} {
  lappend options -dump wopt=$out/words.v
}
set stages [optional SYNTH_STAGES]
if {$stages ne ""} {
  lappend options -stages $stages
}
synthesize {*}$options

write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_checks -path_count 10 > $out/timing.rpt
report_worst_slack > $out/slack.rpt
report_estimate > $out/estimate.rpt
report_memories > $out/memories.rpt
