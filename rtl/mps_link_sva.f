// Assertion checkers of the cell link, bound into its units, simulation only
rtl/link/mps_link_tx_chk.sv
rtl/link/mps_link_rx_chk.sv
rtl/link/mps_link_chk.sv
