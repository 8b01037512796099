// ============================================================================
// mps_link_frame_if.sv : received frames to mps_link_init
// ============================================================================

// good pulses once per good frame, in the cycle the frame is judged, with
// the fields of its sidebands. beat is high in every cycle in which a valid
// beat arrives with rx_up high, good or bad, for the silence rule.
interface mps_link_frame_if;
  import mps_link_pkg::*;

  logic         good;
  link_fields_t fields;
  logic         beat;

  modport rx(output good, output fields, output beat);
  modport init(input good, input fields, input beat);
endinterface
