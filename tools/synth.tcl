# =============================================================================
# synth.tcl : full-size synthesis of alb_top at the slow corner
# =============================================================================

lassign $argv build out_dir
set root    $::env(ALB_ROOT)
set pdk     $::env(PDK_ROOT)/ihp-sg13g2
set cells   $pdk/libs.ref/sg13g2_stdcell
set sram    $pdk/libs.ref/sg13g2_sram
set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 2}]

switch -- $build {
  large   { set build_param 0 }
  small   { set build_param 1 }
  default { error "unknown build $build" }
}

# =============================================================================
# File list
# =============================================================================

# Reads a .f list with +incdir+, -f, -F and ${NAME} from the environment
proc read_list {path files_var includes_var} {
  upvar $files_var files $includes_var includes
  set handle [open $path]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    set line [regsub {(//|#).*$} $line ""]
    set line [regsub -all {\$\{(\w+)\}} $line {$::env(\1)}]
    set line [subst -nocommands -nobackslashes $line]
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {[string match +incdir+* $word]} {
        lappend includes {*}[lrange [split [string range $word 8 end] +] 0 end]
      } elseif {$word eq "-F"} {
        incr i
        read_list [file join [file dirname $path] [lindex $words $i]] files includes
      } elseif {$word eq "-f"} {
        incr i
        read_list [lindex $words $i] files includes
      } else {
        lappend files $word
      }
    }
  }
}

set files {}
set includes {}
read_list $root/rtl/alb.f files includes

# =============================================================================
# Libraries
# =============================================================================

set_thread_count $threads

# The cell library goes first because it sets the units
read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} \
  $cells/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $sram/lib/RM_IHPSG13_*P_*_bm_bist_slow_1p08V_125C.lib]] {
  read_liberty $lib
}

read_lef -tech $cells/lef/sg13g2_tech.lef
read_lef -library $cells/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $sram/lef/RM_IHPSG13_*P_*_bm_bist.lef]] {
  read_lef -library $lef
}

# =============================================================================
# Design
# =============================================================================

set options [list -top alb_top -parameter BUILD=$build_param -ignore_assertions]
foreach dir [lsort -unique $includes] {
  lappend options -include $dir
}
read_rtl {*}$options {*}$files

set_reset_inputs rst_ni
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}
set_design_rules -same_polarity
# Synthesis aims at 12 ns so that the reports at 15.625 ns keep margin, because
# at the real period it spends all spare time on area
set ::env(ALB_SYNTH_PERIOD) 12.0
read_sdc $root/syn/alb.sdc

# =============================================================================
# Synthesis and reports
# =============================================================================

synthesize -effort medium
unset ::env(ALB_SYNTH_PERIOD)
read_sdc $root/syn/alb.sdc

file mkdir $out_dir
write_netlist $out_dir/alb_top.v
report_design_area                      > $out_dir/area.rpt
report_cell_usage                       > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt
report_worst_slack -max                 > $out_dir/slack.rpt
report_worst_slack -min                >> $out_dir/slack.rpt
report_tns -max                        >> $out_dir/slack.rpt
report_checks -path_delay max -path_count 5 > $out_dir/setup_paths.rpt
report_checks -path_delay min -path_count 5 > $out_dir/hold_paths.rpt
report_results                          > $out_dir/results.rpt
