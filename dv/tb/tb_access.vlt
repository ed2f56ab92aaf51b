`verilator_config
// =============================================================================
// tb_access.vlt : internal signals the testbench reads and writes
// =============================================================================

// L1 entries
public_flat_rw -module "pt_l1tlb_array" -var "entry_q"
public_flat_rw -module "pt_l1tlb_array" -var "parity_q"
public_flat_rw -module "pt_l1tlb_array" -var "valid_q"

// L2 way RAMs
public_flat_rw -module "pt_ram_1rw" -var "storage_q"

// Walk request handshake and result arrival of each slice
public_flat_rw -module "pt_top" -var "walk_valid"
public_flat_rw -module "pt_top" -var "walk_ready"
public_flat_rw -module "pt_top" -var "walk_rsp_valid"

// Event counter values, preloaded to reach a carry
public_flat_rw -module "pt_counters" -var "count_q"

// Walk slots and L2 miss registers, for the census of walks a window ends
public_flat_rw -module "pt_walker" -var "busy_q"
public_flat_rw -module "pt_walker" -var "ended_q"
public_flat_rw -module "pt_walker" -var "purge_fire"
public_flat_rw -module "pt_l2tlb_mshr" -var "valid_q"
public_flat_rw -module "pt_l2tlb_mshr" -var "issued_q"
public_flat_rw -module "pt_l2tlb_mshr" -var "stale_q"
public_flat_rw -module "pt_l2tlb" -var "walk_drop"
public_flat_rw -module "pt_top" -var "hold"
public_flat_rw -module "pt_l2tlb" -var "stale_event_q"
