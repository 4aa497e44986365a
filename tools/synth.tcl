# ==============================================================================
# synth.tcl
# gatesyn synthesis and timing of mrn_top, slow corner
# ==============================================================================
#
# gatesyn tools/synth.tcl FILE_LIST SDC MACRO_LIST OUT_DIR [THREADS]
#
# Run from the repository root. MACRO_LIST is the simulation-model list of the
# SRAM macros; only the names of its RM_IHPSG13_* files are used, to pick the
# Liberty models of the same macros. SYNTH_TOP names another top, such as one
# unit, with the same constraints on its ports.

if {[llength $argv] < 4} {
  puts stderr "synth.tcl: FILE_LIST SDC MACRO_LIST OUT_DIR \[THREADS\] expected"
  exit 2
}
lassign $argv file_list sdc_file macro_list out_dir threads
if {$threads eq ""} {
  set threads 4
}
set top mrn_top
if {[info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne ""} {
  set top $::env(SYNTH_TOP)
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
# Cells are grouped by the module they came from, for the per-unit table.
# Logic is still optimized across the borders.
set_keep_hierarchy -all -across

set read_options {}
foreach name $defines {
  lappend read_options -define $name
}
read_rtl -top $top {*}$read_options {*}$sources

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
# SYNTH_STAGES names a folder for the inner stages that guide the equivalence
# checker. Writing them leaves the netlist as it is.
set synth_options [list -removed $out_dir/removed.txt]
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}

# SYNTH_EFFORT raises the mapping effort of a run (low, medium, high, max).
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
  lappend synth_options -effort $::env(SYNTH_EFFORT)
  puts "effort           $::env(SYNTH_EFFORT)"
}

set start [clock milliseconds]
synthesize {*}$synth_options
set seconds [expr {([clock milliseconds] - $start) / 1000.0}]

write_netlist $out_dir/${top}_syn.v

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
proc section {title} {
  puts ""
  puts "==== $title"
}

section "run"
puts "top              $top"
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

# ------------------------------------------------------------------------------
# Per-unit figures
# ------------------------------------------------------------------------------
# Engine units are reported per engine, everything else by its instance under
# the top. Cells outside every unit are the top level's glue.
proc unit_of {name} {
  if {[regexp {^(g_engine\[[0-9]+\])[./](u_[A-Za-z0-9_]+)[./]} $name -> engine unit]} {
    return "$engine.$unit"
  }
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  }
  return "(top level)"
}

section "units"
set flop_names [dict create]
foreach cell [all_registers -cells] {
  dict set flop_names [get_full_name $cell] 1
}

set units [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  if {![dict exists $units $unit]} {
    dict set units $unit {0 0 0 0.0}
  }
  lassign [dict get $units $unit] flops others macros area
  if {[get_property $cell is_macro]} {
    incr macros
  } elseif {[dict exists $flop_names $name]} {
    incr flops
  } else {
    incr others
  }
  set area [expr {$area + [get_property $cell area]}]
  dict set units $unit [list $flops $others $macros $area]
}

puts [format "%-24s %12s %12s %8s %16s" unit flip-flops "other cells" macros "area, um^2"]
set missing {}
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] flops others macros area
  puts [format "%-24s %12d %12d %8d %16.1f" $unit $flops $others $macros $area]
}

# A unit without cells means its hierarchy was lost, so the table is wrong
if {$top ne "mrn_top"} {
  exit 0
}
foreach unit {u_csr u_sched u_dma u_cons u_enc u_rrec u_cpl g_engine[0].u_sc g_engine[0].u_list
              g_engine[0].u_sel} {
  if {![dict exists $units $unit]} {
    lappend missing $unit
  }
}
if {[llength $missing] > 0} {
  puts stderr "synth.tcl: no cells found for [join $missing {, }]"
  exit 2
}
