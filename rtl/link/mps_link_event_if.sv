// ============================================================================
// mps_link_event_if.sv : counter and interrupt events to mps_link_csr
// ============================================================================

// Every event is a one-cycle pulse, except discard_count, which is added
// when discard_valid pulses, and retry_over, a level.
interface mps_link_event_if;
  import mps_link_pkg::*;

  // Transmitter
  logic                frame_sent;
  logic                data_sent;
  logic                data_replayed;
  logic                nak_sent;
  logic                timer_expiry;
  logic                cell_accepted;
  logic                discard_valid;
  logic [LINK_SEQ_W:0] discard_count;
  logic                retry_error;
  logic                retry_over;
  logic                cell_error;

  // Receiver
  logic                frame_received;
  logic                crc_error;
  logic                frame_error;
  logic                seq_error;
  logic                duplicate;
  logic                nak_received;
  logic                stale_frame;
  logic                cell_delivered;

  // Link states
  logic                link_up;
  logic                link_reset;

  modport tx(
    output frame_sent,
    output data_sent,
    output data_replayed,
    output nak_sent,
    output timer_expiry,
    output cell_accepted,
    output discard_valid,
    output discard_count,
    output retry_error,
    output retry_over,
    output cell_error
  );
  modport rx(
    output frame_received,
    output crc_error,
    output frame_error,
    output seq_error,
    output duplicate,
    output nak_received,
    output stale_frame,
    output cell_delivered
  );
  modport init(output link_up, output link_reset);
  modport csr(
    input frame_sent,
    input data_sent,
    input data_replayed,
    input nak_sent,
    input timer_expiry,
    input cell_accepted,
    input discard_valid,
    input discard_count,
    input retry_error,
    input retry_over,
    input cell_error,
    input frame_received,
    input crc_error,
    input frame_error,
    input seq_error,
    input duplicate,
    input nak_received,
    input stale_frame,
    input cell_delivered,
    input link_up,
    input link_reset
  );
endinterface
