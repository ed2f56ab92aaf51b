# =============================================================================
# pnr_route_hold.tcl : hold repair on the routed layout
# =============================================================================

# Hold is repaired before detailed routing on estimated wires, and the routed
# wires can leave some endpoints short of it. Those are mended here on
# extracted parasitics: hold buffers go in, the cells are legalized, and the
# nets that changed are routed again. The margin covers the small change that
# the new routes and the filler cells make.
set hold_routed_margin 5
set hold_routed_rounds 3
set hold_spef          [file join $::env(RESULTS_DIR) 5_2_route_hold.spef]

# -----------------------------------------------------------------------------
# Extracted parasitics, as in the final report
# -----------------------------------------------------------------------------
proc hold_extract {spef} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
}

proc hold_worst {} {
  set worst {}
  foreach corner $::env(CORNERS) {
    lappend worst [worst_slack -min -corner $corner]
  }
  return [tcl::mathfunc::min {*}$worst]
}

proc hold_report {label} {
  foreach corner $::env(CORNERS) {
    puts [format "hold %-18s %-3s setup_worst %10.2f hold_worst %10.2f hold_total %12.2f" \
      $label $corner \
      [worst_slack -max -corner $corner] \
      [worst_slack -min -corner $corner] \
      [total_negative_slack -min -corner $corner]]
  }
}

# -----------------------------------------------------------------------------
# Placement of every instance, to find what the repair changed
# -----------------------------------------------------------------------------
proc hold_placements {block} {
  set placed [dict create]
  foreach inst [$block getInsts] {
    dict set placed [$inst getId] \
      [list [[$inst getMaster] getName] {*}[$inst getLocation] [$inst getOrient]]
  }
  return $placed
}

proc hold_touched_nets {block placed} {
  set nets [dict create]
  foreach inst [$block getInsts] {
    set id [$inst getId]
    set now [list [[$inst getMaster] getName] {*}[$inst getLocation] [$inst getOrient]]
    if {[dict exists $placed $id] && [dict get $placed $id] eq $now} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net eq "NULL" || [$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
      }
      dict set nets [$net getId] $net
    }
  }
  return [dict values $nets]
}

# -----------------------------------------------------------------------------
# Rounds of repair and routing until hold is met
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
hold_extract $hold_spef
hold_report routed

for {set round 1} {$round <= $hold_routed_rounds} {incr round} {
  if {[hold_worst] >= 0} {
    break
  }

  set placed [hold_placements $block]

  global_route -start_incremental
  repair_timing -hold -hold_margin $hold_routed_margin -verbose
  detailed_placement
  global_route -end_incremental

  # The wires of changed nets no longer reach their pins, so they are
  # removed and the detailed router draws them anew
  set touched [hold_touched_nets $block $placed]
  foreach net $touched {
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  puts "hold round $round: [llength $touched] nets routed again"

  detailed_route {*}$::all_args

  hold_extract $hold_spef
  hold_report "round $round"
}

file delete $hold_spef
