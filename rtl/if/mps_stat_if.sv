// ============================================================================
// mps_stat_if.sv : per-port statistics events to mps_csr
// ============================================================================

// Each signal is a one-cycle pulse that counts one event.
interface mps_stat_if;
  logic rx_packet;
  logic drop_dest;
  logic drop_format;
  logic drop_disabled;
  logic drop_multicast;
  logic tx_packet;
  logic tx_error;

  modport ing(
    output rx_packet,
    output drop_dest,
    output drop_format,
    output drop_disabled,
    output drop_multicast
  );
  modport egr(output tx_packet, output tx_error);
  modport csr(
    input rx_packet,
    input drop_dest,
    input drop_format,
    input drop_disabled,
    input drop_multicast,
    input tx_packet,
    input tx_error
  );
endinterface
