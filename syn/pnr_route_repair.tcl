# =============================================================================
# pnr_route_repair.tcl : timing repair on the routed layout
# =============================================================================

# Hold is repaired before detailed routing on estimated wires, and the routed
# wires can leave some endpoints short of it. Those are mended here on
# extracted parasitics: hold buffers go in, the cells are legalized, and the
# nets that changed are routed again. The new buffers and routes can take a
# few ps of setup slack, so setup is repaired in the same rounds. The margins
# cover the small change that the new routes make.
set routed_setup_margin 5
set routed_hold_margin  5
set routed_rounds       3
set routed_spef         [file join $::env(RESULTS_DIR) 5_2_route_repair.spef]

# -----------------------------------------------------------------------------
# Extracted parasitics, as in the final report
# -----------------------------------------------------------------------------
proc routed_extract {spef} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
}

proc routed_worst {kind} {
  set worst {}
  foreach corner $::env(CORNERS) {
    lappend worst [worst_slack $kind -corner $corner]
  }
  return [tcl::mathfunc::min {*}$worst]
}

proc routed_report {label} {
  foreach corner $::env(CORNERS) {
    puts [format "routed %-9s %-3s setup_worst %10.2f setup_total %12.2f hold_worst %10.2f hold_total %12.2f" \
      $label $corner \
      [worst_slack -max -corner $corner] \
      [total_negative_slack -max -corner $corner] \
      [worst_slack -min -corner $corner] \
      [total_negative_slack -min -corner $corner]]
  }
}

# -----------------------------------------------------------------------------
# Placement of every instance, to find what the repair changed
# -----------------------------------------------------------------------------
proc routed_placements {block} {
  set placed [dict create]
  foreach inst [$block getInsts] {
    dict set placed [$inst getId] \
      [list [[$inst getMaster] getName] {*}[$inst getLocation] [$inst getOrient]]
  }
  return $placed
}

proc routed_touched_nets {block placed} {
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
# Rounds of repair and routing until setup and hold are met
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
routed_extract $routed_spef
routed_report routed

set hold_buffers 0
set rounds 0
for {set round 1} {$round <= $routed_rounds} {incr round} {
  if {[routed_worst -min] >= 0 && [routed_worst -max] >= 0} {
    break
  }
  set rounds $round

  set placed [routed_placements $block]

  global_route -start_incremental
  repair_timing -setup_margin $routed_setup_margin -hold_margin $routed_hold_margin -verbose
  set round_buffers [rsz::hold_buffer_count]
  incr hold_buffers $round_buffers
  detailed_placement
  global_route -end_incremental

  # The wires of changed nets no longer reach their pins, so they are
  # removed and the detailed router draws them anew
  set touched [routed_touched_nets $block $placed]
  foreach net $touched {
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
    }
  }
  puts "routed round $round: [llength $touched] nets routed again, $round_buffers hold buffers"

  detailed_route {*}$::all_args

  routed_extract $routed_spef
  routed_report "round $round"
}

file delete $routed_spef

# Figures for the layout check, written also when no round ran
utl::metric_int "timing__repair__rounds" $rounds
utl::metric_int "timing__repair__hold_buffer" $hold_buffers
