# =============================================================================
# synth.tcl : gatesyn synthesis at the ASAP7 slow corner
# =============================================================================
# gatesyn tools/synth.tcl TOP SDC PARAMETERS FILELIST OUTDIR THREADS [KEPT_MODULES..]
# PT_SYNTH_FIGURES in the environment holds figures of set_layout_estimate

lassign $argv top sdc settings flist out threads
set kept [lrange $argv 6 end]

set libs      $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cells     {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz}
set macros    {fakeram_256x128 fakeram7_256x32 fakeram7_64x28}

# -----------------------------------------------------------------------------
# Libraries: standard cells first, as they set the time unit
# -----------------------------------------------------------------------------
set_thread_count $threads
foreach cell $cells {
  read_liberty $libs/asap7sc7p5t_$cell
}
foreach macro $macros {
  read_liberty $libs/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

# Layout estimate, the tool's own unless the make include gives figures
if {[info exists ::env(PT_SYNTH_FIGURES)] && $::env(PT_SYNTH_FIGURES) ne ""} {
  set_layout_estimate -figures $::env(PT_SYNTH_FIGURES)
}

# -----------------------------------------------------------------------------
# Sources from the project's file list
# -----------------------------------------------------------------------------
set sources {}
set includes {}
set list [open $flist r]
foreach line [split [read $list] "\n"] {
  set line [string trim [string map [list "\${PT_ROOT}" $::env(PT_ROOT)] $line]]
  if {$line eq "" || [string match "//*" $line]} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    lappend includes -include [string range $line 8 end]
  } elseif {[string match "+define+*" $line]} {
    lappend includes -define [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $list

# A bare number sets the hart count, and a unit alone takes NAME=VALUE,.. or -
set parameters {}
foreach setting [split $settings ,] {
  if {[string is integer -strict $setting]} {
    lappend parameters -parameter NUM_HARTS=$setting
  } elseif {$setting ne "-"} {
    lappend parameters -parameter $setting
  }
}

# Kept modules keep the ports of the text, with no constant or logic moved
# across them, so that each instance can be proved against its RTL module
if {[llength $kept] > 0} {
  set_keep_hierarchy -in_place {*}$kept
}
read_rtl -top $top {*}$includes -define PT_ASAP7_MACROS=1 {*}$parameters {*}$sources
read_sdc $sdc

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------
# The stages guide the equivalence checker and leave the netlist as it is
synthesize -removed $out/removed.txt -stages $out/stages
write_netlist $out/$top.v
report_cell_usage > $out/cells.txt
report_estimate -path_count 20 > $out/estimate.txt
report_checks -path_count 1000 -format end > $out/checks.txt
