`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

// Every unit names its mps_slot_if port slot, and the counter member is read as slot.slot
lint_off -rule VARHIDDEN -file "*rtl/if/mps_slot_if.sv" -match "*'slot'*"

// The observation interface feeds the slot-level harness, and mps_top leaves it unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/mps_sched_obs_if.sv"

// The last macro kind of each RAM wrapper's table is taken by the default arm of its case
lint_off -rule UNUSEDPARAM -file "*rtl/common/mps_ram_*.sv" -match "*KIND_*"

// The cell size is named for the testbenches, the design counts in beats
lint_off -rule UNUSEDPARAM -file "*rtl/mps_pkg.sv" -match "*'CELL_BYTES'*"
