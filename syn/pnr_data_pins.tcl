# =============================================================================
# pnr_data_pins.tcl : time data pins only before the reset tree
# =============================================================================

# The reset synchronizers drive every register's asynchronous pin through one
# unbuffered net until the resize step builds its tree. Recovery and removal
# checks are left out of the floorplan and global placement steps, so repair
# does not size cells for paths that the tree will shorten. Every later step
# and the final report time them again.
set ::sta_recovery_removal_checks_enabled 0
