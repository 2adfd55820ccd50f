// =============================================================================
// bh_snp_engine_eqy.sv : flat-port shell of the snoop engine
// =============================================================================

module bh_snp_engine_eqy
  import bh_pkg::*;
#(
    parameter int NUM_RNF = 8,
    parameter int ENTRIES = 20,
    parameter int IDX_W   = 5,

    localparam int RNF_W      = $clog2(NUM_RNF),
    localparam int OPCODE_W   = $bits(snp_opcode_e),
    localparam int RESP_ERR_W = $bits(resp_err_e),
    localparam int ERR_TYPE_W = $bits(err_type_e),
    localparam int JOB_W      = 3 + IDX_W + OPCODE_W + NUM_RNF + LINE_ADDR_W + NODEID_W + TXNID_W,
    localparam int DONE_W     = 6 + IDX_W + NUM_RNF + RNF_W + RESP_W + RESP_ERR_W,
    localparam int IN_W       = JOB_W + QOS_W + NODEID_W + 7 + 2 * RSP_FLIT_W + DAT_FLIT_W,
    localparam int OUT_W      = DONE_W + 3 + SNP_FLIT_W + ERR_EVENTS_W + ERR_TYPES + ERR_TYPE_W
                                + ADDR_W + NODEID_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ IN_W - 1:0] in_bus,
    output logic [OUT_W - 1:0] out_bus
);

  logic [NODEID_W-1:0] node_id;

  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();
  bh_snp_chan_if txsnp ();
  bh_rsp_chan_if rxrsp0 ();
  bh_rsp_chan_if rxrsp1 ();
  bh_dat_chan_if rxdat ();
  bh_err_if err ();

  assign {
    snp.job_valid,
    snp.job_idx,
    snp.job_opcode,
    snp.job_targets,
    snp.job_line,
    snp.job_fwd_nid,
    snp.job_fwd_txn_id,
    snp.job_ret_to_src,
    snp.job_dngtsd,
    snp.job_qos,
    node_id,
    txsnp.ready,
    rxrsp0.valid,
    rxrsp0.ready,
    rxrsp0.flit,
    rxrsp1.valid,
    rxrsp1.ready,
    rxrsp1.flit,
    rxdat.valid,
    rxdat.ready,
    rxdat.flit
  } = in_bus;

  assign out_bus = {
    snp.job_ready,
    snp.done_valid,
    snp.done_idx,
    snp.done_holders,
    snp.done_owner_valid,
    snp.done_owner,
    snp.done_data,
    snp.done_dirty,
    snp.done_ptl,
    snp.done_fwded,
    snp.done_fwd_state,
    snp.done_resp_err,
    txsnp.valid,
    txsnp.flit,
    err.valid,
    err.count,
    err.type_mask,
    err.err_type,
    err.addr,
    err.src_id
  };

  bh_snp_engine #(
      .NUM_RNF(NUM_RNF),
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_snp_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(node_id),
      .snp    (snp.engine),
      .txsnp  (txsnp.src),
      .rxrsp0 (rxrsp0.mon),
      .rxrsp1 (rxrsp1.mon),
      .rxdat  (rxdat.mon),
      .err    (err.src)
  );

endmodule
