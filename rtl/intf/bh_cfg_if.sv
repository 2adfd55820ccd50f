// =============================================================================
// bh_cfg_if.sv : register controls and unit status
// =============================================================================

interface bh_cfg_if;
  import bh_pkg::*;

  // Controls
  logic               dmt_en;
  logic               dct_en;
  logic               rxrsp1_en;
  logic [AGING_W-1:0] aging_threshold;
  logic               req_tx_deact;
  logic               mem_tx_deact;

  // Status
  logic               sf_clear_done;
  link_state_e        req_tx_state;
  link_state_e        req_rx_state;
  link_state_e        mem_tx_state;
  link_state_e        mem_rx_state;

  modport regs(
      output dmt_en,
      output dct_en,
      output rxrsp1_en,
      output aging_threshold,
      output req_tx_deact,
      output mem_tx_deact,
      input sf_clear_done,
      input req_tx_state,
      input req_rx_state,
      input mem_tx_state,
      input mem_rx_state
  );

  modport user(
      input dmt_en,
      input dct_en,
      input rxrsp1_en,
      input aging_threshold,
      input req_tx_deact,
      input mem_tx_deact,
      input sf_clear_done,
      input req_tx_state,
      input req_rx_state,
      input mem_tx_state,
      input mem_rx_state
  );
endinterface
