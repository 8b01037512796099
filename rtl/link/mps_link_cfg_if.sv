// ============================================================================
// mps_link_cfg_if.sv : link configuration from mps_link_csr
// ============================================================================

interface mps_link_cfg_if;
  import mps_link_pkg::*;

  logic                    enable;
  logic [LINK_TIMER_W-1:0] replay_timer;
  logic [LINK_LIMIT_W-1:0] retry_limit;
  logic [LINK_TIMER_W-1:0] loss_time;
  logic [LINK_TIMER_W-1:0] holdoff;

  modport csr(
    output enable,
    output replay_timer,
    output retry_limit,
    output loss_time,
    output holdoff
  );
  modport unit(
    input enable,
    input replay_timer,
    input retry_limit,
    input loss_time,
    input holdoff
  );
endinterface
