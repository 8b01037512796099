// ============================================================================
// mps_stat_if.sv : per-port statistics events to mps_csr
// ============================================================================

// Single-bit signals are one-cycle pulses that count one event. The byte
// fields add their value in every cycle. cells_held and fifo_level are levels
// that the registers sample every cycle for the high-water marks. paused_slot
// and xoff_slot pulse in the phase-0 cycle of a slot that counts. cell_marked
// pulses once per marking decision and tx_marked at the first beat of a
// marked packet.
interface mps_stat_if;
  import mps_pkg::*;

  // Ingress
  logic                    rx_packet;
  logic                    rx_multicast;
  logic [STAT_BYTES_W-1:0] rx_bytes;
  logic                    drop_dest;
  logic                    drop_format;
  logic                    drop_disabled;
  logic                    drop_group;

  // Buffer manager
  logic                    cell_enqueued;
  logic [ BUF_COUNT_W-1:0] cells_held;
  logic                    xoff_slot;
  logic                    cell_marked;

  // Fill
  logic                    no_credit;

  // Egress
  logic                    tx_packet;
  logic                    tx_error;
  logic                    tx_multicast;
  logic [STAT_BYTES_W-1:0] tx_bytes;
  logic                    null_cell;
  logic [FIFO_COUNT_W-1:0] fifo_level;
  logic                    paused_slot;
  logic                    tx_marked;

  modport ing(
    output rx_packet,
    output rx_multicast,
    output rx_bytes,
    output drop_dest,
    output drop_format,
    output drop_disabled,
    output drop_group
  );
  modport vbm(
    output cell_enqueued,
    output cells_held,
    output xoff_slot,
    output cell_marked
  );
  modport fill(output no_credit);
  modport egr(
    output tx_packet,
    output tx_error,
    output tx_multicast,
    output tx_bytes,
    output null_cell,
    output fifo_level,
    output paused_slot,
    output tx_marked
  );
  modport csr(
    input rx_packet,
    input rx_multicast,
    input rx_bytes,
    input drop_dest,
    input drop_format,
    input drop_disabled,
    input drop_group,
    input cell_enqueued,
    input cells_held,
    input no_credit,
    input tx_packet,
    input tx_error,
    input tx_multicast,
    input tx_bytes,
    input null_cell,
    input fifo_level,
    input xoff_slot,
    input paused_slot,
    input cell_marked,
    input tx_marked
  );
endinterface
