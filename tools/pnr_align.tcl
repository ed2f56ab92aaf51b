# =============================================================================
# pnr_align.tcl : virtual port clock follows the clock tree
# =============================================================================

# The flow's PNR_ALIGN_VIRTUAL_CLOCKS setting did not reach the steps, so the
# alignment is set here. It is kept in the database for the later steps.
align_virtual_clocks -follow
