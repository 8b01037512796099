`verilator_config
// ============================================================================
// lint_waivers_link.vlt : Verilator lint waivers of the cell link
// ============================================================================

// The switch's packages come in with rtl/mps_rtl.f, and the link uses none of them
lint_off -rule UNUSEDPARAM -file "*rtl/mps_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/egr/mps_egr_pkg.sv"

// Each packing function reads only the fields of its own beat, and the
// reserved bits of a received sideband are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/mps_link_pkg.sv" -match "*'header'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/mps_link_pkg.sv" -match "*'credit_side'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/mps_link_pkg.sv" -match "*'fields'*"

// The link unit reads only the handshake fields of a received frame
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/mps_link_frame_if.sv" -match "*'fields'*"
