lassign $argv top file_list out_dir sdc_file vt
if {$sdc_file eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELIST OUTDIR SDC \[R|L|SL\]"
  exit 2
}
if {$vt eq ""} {
  set vt R
}
file mkdir $out_dir

# slow corner cells
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
set vt_tag [dict get {R RVT L LVT SL SLVT} $vt]
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [list \
  $lib_dir/asap7sc7p5t_SEQ_${vt_tag}_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_INVBUF_${vt_tag}_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_${vt_tag}_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_AO_${vt_tag}_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_${vt_tag}_SS_nldm_211120.lib.gz]
read_lef [list $lef_dir/asap7_tech_1x_201209.lef $lef_dir/asap7sc7p5t_28_${vt}_1x_220121a.lef]

# RAM macros, read after the cells because the first library sets the time unit
set macro_libs [expr {[info exists ::env(SYNTH_MACRO_LIBS)] ? $::env(SYNTH_MACRO_LIBS) : ""}]
set macro_lefs [expr {[info exists ::env(SYNTH_MACRO_LEFS)] ? $::env(SYNTH_MACRO_LEFS) : ""}]
set macro_cells {}
foreach lib $macro_libs {
  read_liberty $lib
  lappend macro_cells [file rootname [file tail $lib]]
}
if {[llength $macro_lefs] > 0} {
  read_lef $macro_lefs
}

# sources, with nested file lists; the simulation model of a macro read from
# Liberty is left out
proc read_file_list {file_list skip} {
  set sources {}
  set list_file [open $file_list]
  foreach line [split [read $list_file] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_file_list $nested $skip]
    } elseif {[file rootname [file tail $line]] ni $skip} {
      lappend sources $line
    }
  }
  close $list_file
  return $sources
}

read_rtl -top $top {*}[read_file_list $file_list $macro_cells]

# design rules
if {[info exists ::env(SYNTH_MEMORY_MAX_BITS)]} {
  set_memory_limit $::env(SYNTH_MEMORY_MAX_BITS)
}
set_design_rules -same_polarity
set_reset_inputs i_rst_n
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 3}]

# Units below the top keep their borders. A flat build of the decompression
# lane came out 1.8 ns late where the same lane with kept units met the clock.
# Names go in as patterns because a name that is not below the top is an error.
if {[info exists ::env(SYNTH_KEEP)]} {
  set keep_modules {}
  foreach module $::env(SYNTH_KEEP) {
    if {$module ne $top} {
      lappend keep_modules "$module*"
    }
  }
  if {[llength $keep_modules] > 0} {
    set_keep_hierarchy {*}$keep_modules
  }
}

read_sdc $sdc_file

# balanced at the clock, or speed for the least period
set goal [expr {[info exists ::env(SYNTH_GOAL)] ? $::env(SYNTH_GOAL) : "balanced"}]
synthesize -goal $goal

# reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_checks -path_count 200 -format end > $out_dir/ends.txt
report_estimate -path_count 5 > $out_dir/estimate.txt
write_netlist $out_dir/$top.v

# unit table line
proc result_field {text name} {
  if {[regexp -line "^$name (\\S+)" $text -> value]} {
    return $value
  }
  return "-"
}

proc rtl_name {pin} {
  regsub {\$_[A-Z0-9_]+_/[A-Z]+$} $pin "" pin
  regsub {/[A-Z]+$} $pin "" pin
  return $pin
}

set results_file [open $out_dir/results.txt]
set results [read $results_file]
close $results_file
set estimate_file [open $out_dir/estimate.txt]
set estimate [read $estimate_file]
close $estimate_file

set period "-"
if {[regexp {period ([0-9.]+)} $estimate -> period]} {
  set period [format %.0f $period]
}

set estimate_slack "-"
set start "-"
set end "-"
foreach {line from to slack} [regexp -all -inline {Path from (\S+) to (\S+?): [^\n]*slack (-?[0-9.]+)} $estimate] {
  if {$estimate_slack eq "-" || $slack < $estimate_slack} {
    set estimate_slack $slack
    set start $from
    set end $to
  }
}
if {$estimate_slack ne "-"} {
  set estimate_slack [format %.0f [expr {round($estimate_slack)}]]
}

set slack [worst_slack -max]
if {$slack > 1e20} {
  set slack "none"
} else {
  set slack [format %.0f [expr {round($slack)}]]
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-16s %8s %10s %8s %8s %8s  %s -> %s" $top \
  [result_field $results cells] [result_field $results area] \
  $period $estimate_slack $slack [rtl_name $start] [rtl_name $end]]
close $summary
