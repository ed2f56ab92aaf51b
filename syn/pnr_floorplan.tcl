# =============================================================================
# pnr_floorplan.tcl : floorplan without timing repair
# =============================================================================

source [file join [file dirname [info script]] pnr_data_pins.tcl]

# Before placement the delays come from wire load models, which put the
# netlist's unbuffered high-fanout nets tens of nanoseconds late. The setup
# margin is lowered in this step alone, so its repair finds no endpoint to
# mend and the repairs after placement do the work.
set ::env(SETUP_SLACK_MARGIN) -1000000

# Cells of the synthesized netlist as read, for the report of each stage
utl::push_metrics_stage "synth__{}"
utl::metric_int "design__instance__count" [llength [[ord::get_db_block] getInsts]]
utl::pop_metrics_stage
