# ==============================================================================
# synth.tcl
# gatesyn synthesis and timing of mrn_top, slow corner
# ==============================================================================
#
# gatesyn tools/synth.tcl FILE_LIST SDC MACRO_LIST OUT_DIR [THREADS]
#
# Run from the repository root. MACRO_LIST is the simulation-model list of the
# SRAM macros; only the names of its RM_IHPSG13_* files are used, to pick the
# Liberty models of the same macros.

if {[llength $argv] < 4} {
  puts stderr "synth.tcl: FILE_LIST SDC MACRO_LIST OUT_DIR \[THREADS\] expected"
  exit 2
}
lassign $argv file_list sdc_file macro_list out_dir threads
if {$threads eq ""} {
  set threads 4
}
if {![info exists ::env(PDK_ROOT)]} {
  puts stderr "synth.tcl: PDK_ROOT is not set"
  exit 2
}

set kit_ref    $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set corner     slow_1p08V_125C
set cell_lib   $kit_ref/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
set tech_lef   $kit_ref/sg13g2_stdcell/lef/sg13g2_tech.lef
set macro_dir  $kit_ref/sg13g2_sram/lib

# ------------------------------------------------------------------------------
# File lists
# ------------------------------------------------------------------------------
# Lines hold one word each: a source, +define+NAME or -f LIST. Comments start
# with //.
proc read_list {path defines_var sources_var} {
  upvar $defines_var defines
  upvar $sources_var sources
  set handle [open $path r]
  set text [read $handle]
  close $handle

  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_list $nested defines sources
    } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
      foreach name [split $names +] {
        if {$name ne ""} {
          lappend defines $name
        }
      }
    } elseif {[regexp {^[-+]} $line]} {
      puts stderr "synth.tcl: $path: option not understood: $line"
      exit 2
    } else {
      lappend sources $line
    }
  }
}

set defines {}
set sources {}
read_list $file_list defines sources

set macro_names {}
set models {}
read_list $macro_list unused models
foreach model $models {
  set name [file rootname [file tail $model]]
  if {[string match RM_IHPSG13_* $name]} {
    lappend macro_names $name
  }
}

# ------------------------------------------------------------------------------
# Libraries
# ------------------------------------------------------------------------------
# Standard cells first, because the first Liberty file sets the units.
read_liberty $cell_lib
foreach name $macro_names {
  set lib $macro_dir/${name}_$corner.lib
  if {![file exists $lib]} {
    puts stderr "synth.tcl: no Liberty model for macro $name"
    exit 2
  }
  read_liberty $lib
}
read_lef -tech $tech_lef

# ------------------------------------------------------------------------------
# Design and constraints
# ------------------------------------------------------------------------------
set read_options {}
foreach name $defines {
  lappend read_options -define $name
}
read_rtl -top mrn_top {*}$read_options {*}$sources

set_design_rules -same_polarity -no_loops
set_reset_inputs rst_ni
set_thread_count $threads

# A raised limit builds a larger array from flip-flops. The default of 4,096
# bits matches the RAM wrapper's mapping rule, so any other value is a waiver.
if {[info exists ::env(SYNTH_MEMORY_MAX_BITS)]} {
  set_memory_limit $::env(SYNTH_MEMORY_MAX_BITS)
  puts "memory limit     $::env(SYNTH_MEMORY_MAX_BITS) bits (waiver)"
}

read_sdc $sdc_file

# ------------------------------------------------------------------------------
# Build
# ------------------------------------------------------------------------------
set start [clock milliseconds]
synthesize -removed $out_dir/removed.txt
set seconds [expr {([clock milliseconds] - $start) / 1000.0}]

write_netlist $out_dir/mrn_top_syn.v

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
proc section {title} {
  puts ""
  puts "==== $title"
}

section "run"
puts "file list        $file_list"
puts "corner           $corner"
puts "macro models     [join $macro_names { }]"
puts "synthesis time   [format %.1f $seconds] s"

section "results"
report_results

section "memories"
report_memories

section "area"
report_design_area

section "cells"
report_cell_usage

section "worst slack"
report_worst_slack -max
report_tns -max

section "endpoints"
report_checks -path_count 2000 -slack_max 0 -format end

section "paths"
report_checks -path_count 10

section "estimate"
report_estimate -path_count 4
