// ============================================================================
// mps_link_ack_if.sv : acknowledgements and credits between rx and tx
// ============================================================================

// Received from the peer: reply_valid with the acknowledgement and NAK flag of
// a good data or idle frame of the current link-up period, credit_valid with
// a credit count the transmitter must take. To send: the expected sequence
// number, a NAK waiting to be sent and the receiver's credit count. nak_sent
// pulses when the transmitter chooses a frame that carries the NAK.
interface mps_link_ack_if;
  import mps_link_pkg::*;

  logic         reply_valid;
  link_seq_t    reply_ack;
  logic         reply_nak;
  logic         credit_valid;
  link_credit_t reply_credit;

  link_seq_t    adv_ack;
  logic         adv_nak;
  link_credit_t adv_credit;

  logic         nak_sent;

  modport rx(
    output reply_valid,
    output reply_ack,
    output reply_nak,
    output credit_valid,
    output reply_credit,
    output adv_ack,
    output adv_nak,
    output adv_credit,
    input nak_sent
  );
  modport tx(
    input reply_valid,
    input reply_ack,
    input reply_nak,
    input credit_valid,
    input reply_credit,
    input adv_ack,
    input adv_nak,
    input adv_credit,
    output nak_sent
  );
endinterface
