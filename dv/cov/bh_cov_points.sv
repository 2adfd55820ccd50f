// =============================================================================
// bh_cov_points.sv : test-plan cover points at the slice ports
// =============================================================================

module bh_cov_points
  import bh_pkg::*;
#(
    parameter int NUM_RNF  = FULL_NUM_RNF,
    parameter int SF_SETS  = FULL_SF_SETS,
    parameter int TRACKERS = FULL_TRACKERS
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NODEID_W-1:0] node_id,

    input logic rx_linkactivereq,
    input logic rx_linkactiveack,
    input logic tx_linkactivereq,
    input logic tx_linkactiveack,
    input logic mem_rx_linkactivereq,
    input logic mem_rx_linkactiveack,
    input logic mem_tx_linkactivereq,
    input logic mem_tx_linkactiveack,

    input logic                  rxreq_flitv,
    input logic [REQ_FLIT_W-1:0] rxreq_flit,
    input logic                  rxrsp0_flitv,
    input logic [RSP_FLIT_W-1:0] rxrsp0_flit,
    input logic                  rxrsp1_flitv,
    input logic [RSP_FLIT_W-1:0] rxrsp1_flit,
    input logic                  rxdat_flitv,
    input logic [DAT_FLIT_W-1:0] rxdat_flit,
    input logic                  txrsp_flitv,
    input logic [RSP_FLIT_W-1:0] txrsp_flit,
    input logic                  txdat_flitv,
    input logic [DAT_FLIT_W-1:0] txdat_flit,
    input logic                  txsnp_flitv,
    input logic [SNP_FLIT_W-1:0] txsnp_flit,

    input logic                  mem_txreq_flitv,
    input logic [REQ_FLIT_W-1:0] mem_txreq_flit,
    input logic                  mem_rxrsp_flitv,
    input logic [RSP_FLIT_W-1:0] mem_rxrsp_flit,
    input logic                  mem_rxdat_flitv,
    input logic [DAT_FLIT_W-1:0] mem_rxdat_flit,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready
);

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // ===========================================================================
  // Request classes
  // ===========================================================================
  localparam int OP_READ_SHARED = 0;
  localparam int OP_READ_CLEAN = 1;
  localparam int OP_READ_ONCE = 2;
  localparam int OP_READ_NO_SNP = 3;
  localparam int OP_READ_UNIQUE = 4;
  localparam int OP_CLEAN_UNIQUE = 5;
  localparam int OP_MAKE_UNIQUE = 6;
  localparam int OP_EVICT = 7;
  localparam int OP_CLEAN_SHARED = 8;
  localparam int OP_CLEAN_INVALID = 9;
  localparam int OP_MAKE_INVALID = 10;
  localparam int OP_WRITE_BACK = 11;
  localparam int OP_WRITE_CLEAN = 12;
  localparam int OP_WRITE_EVICT = 13;
  localparam int OP_WRITE_UNIQUE_FULL = 14;
  localparam int OP_WRITE_UNIQUE_PTL = 15;
  localparam int OP_ATOMIC_STORE = 16;
  localparam int OP_ATOMIC_LOAD = 17;
  localparam int OP_ATOMIC_SWAP = 18;
  localparam int OP_ATOMIC_COMPARE = 19;
  localparam int OP_OTHER = 20;

  function automatic int op_class(input logic [REQ_OPCODE_W-1:0] opcode);
    case (opcode)
      REQ_READ_SHARED:       return OP_READ_SHARED;
      REQ_READ_CLEAN:        return OP_READ_CLEAN;
      REQ_READ_ONCE:         return OP_READ_ONCE;
      REQ_READ_NO_SNP:       return OP_READ_NO_SNP;
      REQ_READ_UNIQUE:       return OP_READ_UNIQUE;
      REQ_CLEAN_UNIQUE:      return OP_CLEAN_UNIQUE;
      REQ_MAKE_UNIQUE:       return OP_MAKE_UNIQUE;
      REQ_EVICT:             return OP_EVICT;
      REQ_CLEAN_SHARED:      return OP_CLEAN_SHARED;
      REQ_CLEAN_INVALID:     return OP_CLEAN_INVALID;
      REQ_MAKE_INVALID:      return OP_MAKE_INVALID;
      REQ_WRITE_BACK_FULL:   return OP_WRITE_BACK;
      REQ_WRITE_CLEAN_FULL:  return OP_WRITE_CLEAN;
      REQ_WRITE_EVICT_FULL:  return OP_WRITE_EVICT;
      REQ_WRITE_UNIQUE_FULL: return OP_WRITE_UNIQUE_FULL;
      REQ_WRITE_UNIQUE_PTL:  return OP_WRITE_UNIQUE_PTL;
      REQ_ATOMIC_SWAP:       return OP_ATOMIC_SWAP;
      REQ_ATOMIC_COMPARE:    return OP_ATOMIC_COMPARE;
      default: begin
        if ((opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_STORE) return OP_ATOMIC_STORE;
        if ((opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_LOAD) return OP_ATOMIC_LOAD;
        return OP_OTHER;
      end
    endcase
  endfunction

  // ===========================================================================
  // Cover groups
  // ===========================================================================
  // Granted state of every completion: CompData from the home, DMTResp of a
  // DMT read, FwdState of a forwarded snoop, Resp of Comp and CompDBIDResp
  covergroup cg_grant with function sample (int op, logic [RESP_W-1:0] resp);
    cp_op: coverpoint op {
      bins read_shared = {OP_READ_SHARED};
      bins read_clean = {OP_READ_CLEAN};
      bins read_once = {OP_READ_ONCE};
      bins read_no_snp = {OP_READ_NO_SNP};
      bins read_unique = {OP_READ_UNIQUE};
      bins clean_unique = {OP_CLEAN_UNIQUE};
      bins make_unique = {OP_MAKE_UNIQUE};
      bins evict = {OP_EVICT};
      bins clean_shared = {OP_CLEAN_SHARED};
      bins clean_invalid = {OP_CLEAN_INVALID};
      bins make_invalid = {OP_MAKE_INVALID};
      bins write_back = {OP_WRITE_BACK};
      bins write_clean = {OP_WRITE_CLEAN};
      bins write_evict = {OP_WRITE_EVICT};
      bins write_unique_full = {OP_WRITE_UNIQUE_FULL};
      bins write_unique_ptl = {OP_WRITE_UNIQUE_PTL};
      bins atomic_store = {OP_ATOMIC_STORE};
      bins atomic_load = {OP_ATOMIC_LOAD};
      bins atomic_swap = {OP_ATOMIC_SWAP};
      bins atomic_compare = {OP_ATOMIC_COMPARE};
    }
    cp_resp: coverpoint resp {
      bins i = {RESP_I}; bins sc = {RESP_SC}; bins uc = {RESP_UC}; bins ud_pd = {RESP_UD_PD};
    }
    op_x_resp: cross cp_op, cp_resp;
  endgroup

  // RespErr of the same completions
  covergroup cg_resp_err with function sample (int op, logic [RESP_ERR_W-1:0] resp_err);
    cp_op: coverpoint op {
      bins read_shared = {OP_READ_SHARED};
      bins read_clean = {OP_READ_CLEAN};
      bins read_once = {OP_READ_ONCE};
      bins read_no_snp = {OP_READ_NO_SNP};
      bins read_unique = {OP_READ_UNIQUE};
      bins clean_unique = {OP_CLEAN_UNIQUE};
      bins write_unique_ptl = {OP_WRITE_UNIQUE_PTL};
      bins atomic_store = {OP_ATOMIC_STORE};
      bins atomic_load = {OP_ATOMIC_LOAD};
      bins atomic_swap = {OP_ATOMIC_SWAP};
      bins atomic_compare = {OP_ATOMIC_COMPARE};
    }
    cp_err: coverpoint resp_err {
      bins ok = {RESP_ERR_OK};
      bins exok = {RESP_ERR_EXOK};
      bins derr = {RESP_ERR_DERR};
      bins nderr = {RESP_ERR_NDERR};
    }
    op_x_err: cross cp_op, cp_err;
  endgroup

  // Snoop answers, one bin per cell of the RN-F snoop table: answer kind
  // (R SnpResp, D SnpRespData, P SnpRespDataPtl, F SnpRespFwded), Resp and
  // FwdState
  `define BH_COV_SNP(op, kind, resp, fwd) (((op) << 9) | ((kind) << 6) | ((resp) << 3) | (fwd))
  localparam int ANS_RESP = 0;
  localparam int ANS_DATA = 1;
  localparam int ANS_PTL = 2;
  localparam int ANS_FWD = 3;

  covergroup cg_snoop with function sample (int code);
    cp_answer: coverpoint code {
      bins shared_from_i = {`BH_COV_SNP(SNP_SHARED, ANS_RESP, 0, 0)};
      bins shared_from_sc_uc = {`BH_COV_SNP(SNP_SHARED, ANS_RESP, 1, 0)};
      bins shared_from_ud_sd = {`BH_COV_SNP(SNP_SHARED, ANS_DATA, 3, 0)};
      bins shared_from_udp = {`BH_COV_SNP(SNP_SHARED, ANS_PTL, 4, 0)};
      bins clean_from_i = {`BH_COV_SNP(SNP_CLEAN, ANS_RESP, 0, 0)};
      bins clean_from_sc_uc = {`BH_COV_SNP(SNP_CLEAN, ANS_RESP, 1, 0)};
      bins clean_from_ud_sd = {`BH_COV_SNP(SNP_CLEAN, ANS_DATA, 3, 0)};
      bins clean_from_udp = {`BH_COV_SNP(SNP_CLEAN, ANS_PTL, 4, 0)};
      bins once_from_i = {`BH_COV_SNP(SNP_ONCE, ANS_RESP, 0, 0)};
      bins once_from_sc = {`BH_COV_SNP(SNP_ONCE, ANS_RESP, 1, 0)};
      bins once_from_uc = {`BH_COV_SNP(SNP_ONCE, ANS_RESP, 2, 0)};
      bins once_from_ud = {`BH_COV_SNP(SNP_ONCE, ANS_DATA, 2, 0)};
      bins once_from_sd = {`BH_COV_SNP(SNP_ONCE, ANS_DATA, 3, 0)};
      bins once_from_udp = {`BH_COV_SNP(SNP_ONCE, ANS_PTL, 4, 0)};
      bins unique_from_i_sc_uc = {`BH_COV_SNP(SNP_UNIQUE, ANS_RESP, 0, 0)};
      bins unique_from_ud_sd = {`BH_COV_SNP(SNP_UNIQUE, ANS_DATA, 4, 0)};
      bins unique_from_udp = {`BH_COV_SNP(SNP_UNIQUE, ANS_PTL, 4, 0)};
      bins clean_invalid_from_i_sc_uc = {`BH_COV_SNP(SNP_CLEAN_INVALID, ANS_RESP, 0, 0)};
      bins clean_invalid_from_ud_sd = {`BH_COV_SNP(SNP_CLEAN_INVALID, ANS_DATA, 4, 0)};
      bins clean_invalid_from_udp = {`BH_COV_SNP(SNP_CLEAN_INVALID, ANS_PTL, 4, 0)};
      bins make_invalid_any = {`BH_COV_SNP(SNP_MAKE_INVALID, ANS_RESP, 0, 0)};
      bins clean_shared_from_i = {`BH_COV_SNP(SNP_CLEAN_SHARED, ANS_RESP, 0, 0)};
      bins clean_shared_from_sc = {`BH_COV_SNP(SNP_CLEAN_SHARED, ANS_RESP, 1, 0)};
      bins clean_shared_from_uc = {`BH_COV_SNP(SNP_CLEAN_SHARED, ANS_RESP, 2, 0)};
      bins clean_shared_from_ud = {`BH_COV_SNP(SNP_CLEAN_SHARED, ANS_DATA, 6, 0)};
      bins clean_shared_from_sd = {`BH_COV_SNP(SNP_CLEAN_SHARED, ANS_DATA, 5, 0)};
      bins clean_shared_from_udp = {`BH_COV_SNP(SNP_CLEAN_SHARED, ANS_PTL, 4, 0)};
      bins shared_fwd_from_i = {`BH_COV_SNP(SNP_SHARED_FWD, ANS_RESP, 0, 0)};
      bins shared_fwd_from_sc_uc = {`BH_COV_SNP(SNP_SHARED_FWD, ANS_FWD, 1, 1)};
      bins shared_fwd_from_ud_sd = {`BH_COV_SNP(SNP_SHARED_FWD, ANS_FWD, 3, 1)};
      bins shared_fwd_from_udp = {`BH_COV_SNP(SNP_SHARED_FWD, ANS_PTL, 4, 0)};
      bins unique_fwd_from_i = {`BH_COV_SNP(SNP_UNIQUE_FWD, ANS_RESP, 0, 0)};
      bins unique_fwd_from_sc_uc = {`BH_COV_SNP(SNP_UNIQUE_FWD, ANS_FWD, 0, 2)};
      bins unique_fwd_from_ud_sd = {`BH_COV_SNP(SNP_UNIQUE_FWD, ANS_FWD, 0, 6)};
      bins unique_fwd_from_udp = {`BH_COV_SNP(SNP_UNIQUE_FWD, ANS_PTL, 4, 0)};
    }
  endgroup

  // DCT and its fallback through the home
  localparam int DCT_SHARED_FORWARDED = 0;
  localparam int DCT_UNIQUE_FORWARDED = 1;
  localparam int DCT_SHARED_FALLBACK = 2;
  localparam int DCT_UNIQUE_FALLBACK = 3;
  localparam int DCT_FALLBACK_DMT = 4;
  localparam int DCT_FALLBACK_HOME_READ = 5;
  localparam int DCT_FALLBACK_HOME_DATA = 6;

  covergroup cg_dct with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins shared_forwarded = {DCT_SHARED_FORWARDED};
      bins unique_forwarded = {DCT_UNIQUE_FORWARDED};
      bins shared_fallback = {DCT_SHARED_FALLBACK};
      bins unique_fallback = {DCT_UNIQUE_FALLBACK};
      bins fallback_dmt_read = {DCT_FALLBACK_DMT};
      bins fallback_home_read = {DCT_FALLBACK_HOME_READ};
      bins fallback_home_data = {DCT_FALLBACK_HOME_DATA};
    }
  endgroup

  // Corner cases of the requirements
  localparam int CORNER_BI_CROSS_WB_BEFORE_DBID = 0;
  localparam int CORNER_BI_CROSS_WB_AFTER_DBID = 1;
  localparam int CORNER_MAKE_UNIQUE_PEER_UD = 2;
  localparam int CORNER_COMPACK_BEFORE_FWD_RESP = 3;
  localparam int CORNER_COMPACK_WITH_FWD_RESP = 4;
  localparam int CORNER_EXCL_STORE_AFTER_WRITE = 5;
  localparam int CORNER_EXCL_STORE_PASS = 6;
  localparam int CORNER_STORM_LOWEST_QOS_WINS = 7;
  localparam int CORNER_MAKE_UNIQUE_PEER_UNIQUE = 8;

  covergroup cg_corner with function sample (int corner);
    cp_corner: coverpoint corner {
      bins bi_cross_wb_before_dbid = {CORNER_BI_CROSS_WB_BEFORE_DBID};
      bins bi_cross_wb_after_dbid = {CORNER_BI_CROSS_WB_AFTER_DBID};
      bins make_unique_peer_ud = {CORNER_MAKE_UNIQUE_PEER_UD};
      bins compack_before_fwd_resp = {CORNER_COMPACK_BEFORE_FWD_RESP};
      bins compack_with_fwd_resp = {CORNER_COMPACK_WITH_FWD_RESP};
      bins excl_store_after_write = {CORNER_EXCL_STORE_AFTER_WRITE};
      bins excl_store_pass = {CORNER_EXCL_STORE_PASS};
      bins storm_lowest_qos_wins = {CORNER_STORM_LOWEST_QOS_WINS};
      bins make_unique_peer_unique = {CORNER_MAKE_UNIQUE_PEER_UNIQUE};
    }
  endgroup

  // RetryAck per QoS and credit type, PCrdGrant per credit type
  covergroup cg_retry with function sample (logic [QOS_W-1:0] qos, logic [PCRD_TYPE_W-1:0] kind);
    cp_qos: coverpoint qos;
    cp_type: coverpoint kind {
      bins shared = {PCRD_SHARED};
      bins copy_back = {PCRD_COPY_BACK};
      bins write_atomic = {PCRD_WRITE_ATOMIC};
    }
    qos_x_type: cross cp_qos, cp_type;
  endgroup

  covergroup cg_grant_credit with function sample (logic [PCRD_TYPE_W-1:0] kind);
    cp_type: coverpoint kind {
      bins shared = {PCRD_SHARED};
      bins copy_back = {PCRD_COPY_BACK};
      bins write_atomic = {PCRD_WRITE_ATOMIC};
    }
  endgroup

  // Data errors at the ports
  localparam int DERR_MEM_READ = 0;
  localparam int NDERR_MEM_READ = 1;
  localparam int DERR_MEM_WRITE = 2;
  localparam int NDERR_MEM_WRITE = 3;
  localparam int DERR_REQ_DATA = 6;
  localparam int POISON_REQ_DATA = 7;
  localparam int POISON_MEM_DATA = 8;

  covergroup cg_data_error with function sample (int kind);
    cp_kind: coverpoint kind {
      bins derr_home_read = {DERR_MEM_READ};
      bins nderr_home_read = {NDERR_MEM_READ};
      bins derr_mem_write = {DERR_MEM_WRITE};
      bins nderr_mem_write = {NDERR_MEM_WRITE};
      bins derr_requester_data = {DERR_REQ_DATA};
      bins poison_requester_data = {POISON_REQ_DATA};
      bins poison_mem_data = {POISON_MEM_DATA};
    }
  endgroup

  // Link states and their transitions, per link
  localparam int LINK_REQ_RX = 0;
  localparam int LINK_REQ_TX = 1;
  localparam int LINK_MEM_RX = 2;
  localparam int LINK_MEM_TX = 3;

  covergroup cg_link with function sample (int link, int state, int step);
    cp_link: coverpoint link {
      bins req_rx = {LINK_REQ_RX};
      bins req_tx = {LINK_REQ_TX};
      bins mem_rx = {LINK_MEM_RX};
      bins mem_tx = {LINK_MEM_TX};
    }
    cp_state: coverpoint state {
      bins stop = {0}; bins activate = {2}; bins run = {3}; bins deactivate = {1};
    }
    cp_step: coverpoint step {
      bins stop_to_activate = {(0 << 2) | 2};
      bins activate_to_run = {(2 << 2) | 3};
      bins run_to_deactivate = {(3 << 2) | 1};
      bins deactivate_to_stop = {(1 << 2) | 0};
    }
    link_x_state: cross cp_link, cp_state;
    link_x_step: cross cp_link, cp_step;
  endgroup

  // Both requester RSP channels
  covergroup cg_rsp_channel with function sample (int channel, logic [RSP_OPCODE_W-1:0] opcode);
    cp_channel: coverpoint channel {bins rxrsp0 = {0}; bins rxrsp1 = {1}; bins both = {2};}
    cp_opcode: coverpoint opcode {
      bins snp_resp = {RSP_SNP_RESP};
      bins comp_ack = {RSP_COMP_ACK};
      bins snp_resp_fwded = {RSP_SNP_RESP_FWDED};
    }
    channel_x_opcode: cross cp_channel, cp_opcode;
  endgroup

  covergroup cg_rsp1_mode with function sample (bit enabled);
    cp_enabled: coverpoint enabled {bins off = {0}; bins on = {1};}
  endgroup

  // Reads whose miss takes a valid victim: early home-bound reads by opcode,
  // victim kind, data timing and memory error, and DMT reads after the way
  localparam int VICTIM_READ_SHARED = 0;
  localparam int VICTIM_READ_CLEAN = 1;
  localparam int VICTIM_READ_UNIQUE = 2;
  localparam int VICTIM_OWNER = 3;
  localparam int VICTIM_SHARERS = 4;
  localparam int VICTIM_DATA_BEFORE_WAY = 5;
  localparam int VICTIM_MEM_DERR = 6;
  localparam int VICTIM_MEM_NDERR = 7;
  localparam int VICTIM_DMT_AFTER_WAY = 8;

  covergroup cg_victim_read with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins early_read_shared = {VICTIM_READ_SHARED};
      bins early_read_clean = {VICTIM_READ_CLEAN};
      bins early_read_unique = {VICTIM_READ_UNIQUE};
      bins early_owner_victim = {VICTIM_OWNER};
      bins early_sharer_victim = {VICTIM_SHARERS};
      bins early_data_before_way = {VICTIM_DATA_BEFORE_WAY};
      bins early_mem_derr = {VICTIM_MEM_DERR};
      bins early_mem_nderr = {VICTIM_MEM_NDERR};
      bins dmt_after_way = {VICTIM_DMT_AFTER_WAY};
    }
  endgroup

  cg_grant        grant_cov = new();
  cg_resp_err     resp_err_cov = new();
  cg_snoop        snoop_cov = new();
  cg_dct          dct_cov = new();
  cg_corner       corner_cov = new();
  cg_retry        retry_cov = new();
  cg_grant_credit grant_credit_cov = new();
  cg_data_error   data_error_cov = new();
  cg_link         link_cov = new();
  cg_rsp_channel  rsp_channel_cov = new();
  cg_rsp1_mode    rsp1_mode_cov = new();
  cg_victim_read  victim_read_cov = new();

  // ===========================================================================
  // Transaction context, rebuilt from the flits
  // ===========================================================================
  typedef struct {
    int                op;
    line_t             line;
    logic [QOS_W-1:0]  qos;
    logic              excl;
    logic [LPID_W-1:0] lpid;
  } req_info_t;

  typedef struct {
    bit    forwarding;
    bit    for_unique;
    int    requester;
    int    requester_txn;
    int    target;
    line_t line;
    bit    answered;
    longint ack_cycle;
  } snoop_info_t;

  typedef struct {
    bit    valid;
    line_t line;
    bit    broken;
  } monitor_t;

  req_info_t                      requests    [int];
  int                             dbid_req    [int];
  snoop_info_t                    snoops      [int];
  int                             fallback    [int];
  int                             write_backs [longint];
  longint                         wb_by_dbid  [int];
  bit                             known_ud    [longint];
  bit                             known_unique[longint];
  monitor_t                       monitors    [int];
  int                             owed_count  [int];
  int                             owed_qos    [int];
  int                             link_state  [4];
  logic        [SNP_OPCODE_W-1:0] snoop_opcode[int];
  longint                         cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int req_key(input logic [NODEID_W-1:0] node, input logic [TXNID_W-1:0] txn);
    return int'(node) * 4096 + int'(txn);
  endfunction

  function automatic longint line_key(input int node, input line_t line);
    return (longint'(node) << LINE_ADDR_W) | longint'(line);
  endfunction

  function automatic int snoop_key(input logic [NODEID_W-1:0] node, input logic [TXNID_W-1:0] dbid);
    return int'(node) * 4096 + int'(dbid);
  endfunction

  function automatic bit is_write_op(input int op);
    return op inside {OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_WRITE_UNIQUE_FULL,
                      OP_WRITE_UNIQUE_PTL, OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP,
                      OP_ATOMIC_COMPARE};
  endfunction

  // A grant of UD to a node, from any of the three data sources
  function automatic void note_grant(input int key, input logic [RESP_W-1:0] resp);
    req_info_t r;
    if (!requests.exists(key)) return;
    r = requests[key];
    grant_cov.sample(r.op, resp);
    if (resp == RESP_UD_PD) known_ud[line_key(key/4096, r.line)] = 1;
    if (resp == RESP_UC || resp == RESP_UD_PD) known_unique[line_key(key/4096, r.line)] = 1;
  endfunction

  function automatic void note_resp_err(input int key, input logic [RESP_ERR_W-1:0] resp_err);
    if (requests.exists(key)) resp_err_cov.sample(requests[key].op, resp_err);
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  req_flit_t rxreq;
  assign rxreq = req_flit_t'(rxreq_flit);

  always @(posedge clk) begin
    if (rst_n && rxreq_flitv && rxreq.opcode != REQ_LCRD_RETURN && rxreq.opcode != REQ_PCRD_RETURN) begin
      req_info_t r;
      int        key;
      int        lp;
      r.op   = op_class(rxreq.opcode);
      r.line = rxreq.addr[ADDR_W-1:6];
      r.qos  = rxreq.qos;
      r.excl = rxreq.excl;
      r.lpid = rxreq.lpid;
      key    = req_key(rxreq.src_id, rxreq.txn_id);
      requests[key] = r;
      lp = int'(rxreq.src_id) * 2 + int'(rxreq.lpid);

      // Every request of a node ends what it knew of its own copy
      known_ud.delete(line_key(int'(rxreq.src_id), r.line));
      known_unique.delete(line_key(int'(rxreq.src_id), r.line));

      if (r.op == OP_WRITE_BACK) write_backs[line_key(int'(rxreq.src_id), r.line)] = 1;

      // MakeUnique while a peer holds UD
      if (r.op == OP_MAKE_UNIQUE) begin
        for (int node = 0; node < NUM_RNF; node++) begin
          if (node != int'(rxreq.src_id) && known_ud.exists(line_key(node, r.line)))
            corner_cov.sample(CORNER_MAKE_UNIQUE_PEER_UD);
          if (node != int'(rxreq.src_id) && known_unique.exists(line_key(node, r.line)))
            corner_cov.sample(CORNER_MAKE_UNIQUE_PEER_UNIQUE);
        end
      end

      // Exclusive monitors: a load sets, a write of another processor breaks
      if (rxreq.excl && (r.op == OP_READ_SHARED || r.op == OP_READ_CLEAN)) begin
        monitors[lp] = '{valid: 1, line: r.line, broken: 0};
      end
      if (is_write_op(r.op)) begin
        foreach (monitors[other]) begin
          if (other != lp && monitors[other].valid && monitors[other].line == r.line)
            monitors[other].broken = 1;
        end
      end
    end
  end

  // ===========================================================================
  // Responses to requesters
  // ===========================================================================
  rsp_flit_t txrsp;
  assign txrsp = rsp_flit_t'(txrsp_flit);

  always @(posedge clk) begin
    if (rst_n && txrsp_flitv) begin
      int key;
      key = req_key(txrsp.tgt_id, txrsp.txn_id);
      case (txrsp.opcode)
        RSP_COMP, RSP_COMP_DBID_RESP: begin
          note_grant(key, txrsp.resp);
          note_resp_err(key, txrsp.resp_err);
          if (requests.exists(key)) begin
            req_info_t r;
            int        lp;
            r  = requests[key];
            lp = int'(txrsp.tgt_id) * 2 + int'(r.lpid);
            if (r.op == OP_MAKE_UNIQUE) known_ud[line_key(int'(txrsp.tgt_id), r.line)] = 1;
            if (r.op == OP_CLEAN_UNIQUE && r.excl) begin
              if (monitors.exists(
                      lp
                  ) && monitors[lp].broken && txrsp.resp == RESP_SC &&
                      txrsp.resp_err == RESP_ERR_OK)
                corner_cov.sample(CORNER_EXCL_STORE_AFTER_WRITE);
              if (txrsp.resp_err == RESP_ERR_EXOK) corner_cov.sample(CORNER_EXCL_STORE_PASS);
              monitors[lp] = '{valid: txrsp.resp == RESP_SC, line: r.line, broken: 0};
            end
            if (txrsp.opcode == RSP_COMP_DBID_RESP && r.op == OP_WRITE_BACK) begin
              longint wb;
              wb = line_key(int'(txrsp.tgt_id), r.line);
              if (write_backs.exists(wb)) write_backs[wb] = 2;
              wb_by_dbid[int'(txrsp.dbid)] = wb;
            end
          end
        end
        RSP_RETRY_ACK: begin
          int record;
          record = int'(txrsp.tgt_id) * 16 + int'(txrsp.pcrd_type);
          if (requests.exists(key)) begin
            retry_cov.sample(requests[key].qos, txrsp.pcrd_type);
            if (!owed_count.exists(record) || owed_count[record] == 0) begin
              owed_count[record] = 0;
              owed_qos[record]   = 0;
            end
            owed_count[record]++;
            if (int'(requests[key].qos) > owed_qos[record])
              owed_qos[record] = int'(requests[key].qos);
            write_backs.delete(line_key(int'(txrsp.tgt_id), requests[key].line));
          end
        end
        RSP_PCRD_GRANT: begin
          int record;
          int waiting;
          int lowest;
          int highest;
          record = int'(txrsp.tgt_id) * 16 + int'(txrsp.pcrd_type);
          grant_credit_cov.sample(txrsp.pcrd_type);
          waiting = 0;
          lowest  = 16;
          highest = -1;
          foreach (owed_count[other]) begin
            if (owed_count[other] > 0) begin
              waiting++;
              if (owed_qos[other] < lowest) lowest = owed_qos[other];
              if (owed_qos[other] > highest) highest = owed_qos[other];
            end
          end
          if (owed_count.exists(record) && owed_count[record] > 0) begin
            if (waiting >= 4 && owed_qos[record] == lowest && highest > lowest)
              corner_cov.sample(CORNER_STORM_LOWEST_QOS_WINS);
            owed_count[record]--;
          end
        end
        default: ;
      endcase
    end
  end

  // CompData from the home
  dat_flit_t txdat;
  assign txdat = dat_flit_t'(txdat_flit);

  always @(posedge clk) begin
    if (rst_n && txdat_flitv && txdat.opcode == DAT_COMP_DATA && txdat.data_id == DATA_ID_LOW) begin
      int key;
      key = req_key(txdat.tgt_id, txdat.txn_id);
      note_grant(key, txdat.resp);
      note_resp_err(key, txdat.resp_err);
      if (fallback.exists(int'(txdat.dbid))) begin
        dct_cov.sample(DCT_FALLBACK_HOME_DATA);
        fallback.delete(int'(txdat.dbid));
      end
    end
  end

  // ===========================================================================
  // Snoops and their answers
  // ===========================================================================
  snp_flit_t txsnp;
  assign txsnp = snp_flit_t'(txsnp_flit);

  always @(posedge clk) begin
    if (rst_n && txsnp_flitv && txsnp.opcode != SNP_LCRD_RETURN) begin
      snoop_info_t s;
      line_t       line;
      longint      wb;
      line = txsnp.addr[ADDR_W-1:6];
      s.forwarding = (txsnp.opcode == SNP_SHARED_FWD) || (txsnp.opcode == SNP_UNIQUE_FWD);
      s.for_unique = txsnp.opcode == SNP_UNIQUE_FWD;
      s.requester = int'(txsnp.fwd_nid);
      s.requester_txn = int'(txsnp.fwd_txn_id);
      s.target = int'(txsnp.tgt_id);
      s.line = line;
      s.answered = 0;
      s.ack_cycle = -1;
      snoops[snoop_key(txsnp.tgt_id, txsnp.txn_id)] = s;
      snoop_opcode[snoop_key(txsnp.tgt_id, txsnp.txn_id)] = txsnp.opcode;

      // Back-invalidation crossing a WriteBackFull from the same requester
      wb = line_key(int'(txsnp.tgt_id), line);
      if (txsnp.opcode == SNP_CLEAN_INVALID && int'(txsnp.txn_id) >= TRACKERS && write_backs.exists(
              wb
          )) begin
        corner_cov.sample(
            write_backs[wb] == 2 ? CORNER_BI_CROSS_WB_AFTER_DBID : CORNER_BI_CROSS_WB_BEFORE_DBID);
      end
    end
  end

  // One answer from node, to the snoop of DBID dbid
  function automatic void note_answer(
      input logic [NODEID_W-1:0] node, input logic [TXNID_W-1:0] dbid, input int kind,
      input logic [RESP_W-1:0] resp, input logic [RESP_W-1:0] fwd_state);
    int          key;
    snoop_info_t s;
    key = snoop_key(node, dbid);
    if (!snoops.exists(key) || snoops[key].answered) return;
    s = snoops[key];
    snoop_cov.sample(
        `BH_COV_SNP(
        int'(snoop_opcode[key]), kind, int'(resp), kind == ANS_FWD ? int'(fwd_state) : 0));
    if (!(kind == ANS_DATA && resp == RESP_UD)) known_ud.delete(line_key(int'(node), s.line));
    if (!(kind == ANS_DATA && resp == RESP_UD) && !(kind == ANS_RESP && resp == RESP_UC))
      known_unique.delete(line_key(int'(node), s.line));
    if (s.forwarding) begin
      if (kind == ANS_FWD) begin
        dct_cov.sample(s.for_unique ? DCT_UNIQUE_FORWARDED : DCT_SHARED_FORWARDED);
        note_grant(req_key(NODEID_W'(s.requester), TXNID_W'(s.requester_txn)), fwd_state);
        if (fwd_state == RESP_UD_PD) known_ud[line_key(s.requester, s.line)] = 1;
      end else begin
        dct_cov.sample(s.for_unique ? DCT_UNIQUE_FALLBACK : DCT_SHARED_FALLBACK);
        fallback[int'(dbid)] = 1;
      end
      if (s.ack_cycle == cycle) corner_cov.sample(CORNER_COMPACK_WITH_FWD_RESP);
      else if (s.ack_cycle >= 0) corner_cov.sample(CORNER_COMPACK_BEFORE_FWD_RESP);
    end
    snoops[key].answered = 1;
  endfunction

  // CompAck of a requester whose request has a forwarding snoop open
  function automatic void note_ack(input logic [NODEID_W-1:0] requester,
                                   input logic [TXNID_W-1:0] dbid);
    foreach (snoops[key]) begin
      if ((key % 4096) == int'(dbid) && snoops[key].forwarding && !snoops[key].answered &&
          snoops[key].requester == int'(requester))
        snoops[key].ack_cycle = cycle;
    end
  endfunction

  rsp_flit_t rxrsp0;
  rsp_flit_t rxrsp1;
  dat_flit_t rxdat;
  assign rxrsp0 = rsp_flit_t'(rxrsp0_flit);
  assign rxrsp1 = rsp_flit_t'(rxrsp1_flit);
  assign rxdat  = dat_flit_t'(rxdat_flit);

  function automatic int answer_kind(input logic [RSP_OPCODE_W-1:0] opcode);
    return opcode == RSP_SNP_RESP_FWDED ? ANS_FWD : ANS_RESP;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit valid0;
      bit valid1;
      valid0 = rxrsp0_flitv && rxrsp0.opcode != RSP_LCRD_RETURN;
      valid1 = rxrsp1_flitv && rxrsp1.opcode != RSP_LCRD_RETURN;
      if (valid0) rsp_channel_cov.sample(0, rxrsp0.opcode);
      if (valid1) rsp_channel_cov.sample(1, rxrsp1.opcode);
      if (valid0 && valid1) rsp_channel_cov.sample(2, rxrsp1.opcode);

      // CompAcks first, so an answer of the same cycle sees them
      if (valid0 && rxrsp0.opcode == RSP_COMP_ACK) note_ack(rxrsp0.src_id, rxrsp0.txn_id);
      if (valid1 && rxrsp1.opcode == RSP_COMP_ACK) note_ack(rxrsp1.src_id, rxrsp1.txn_id);

      if (valid0 && rxrsp0.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED})
        note_answer(rxrsp0.src_id, rxrsp0.txn_id, answer_kind(rxrsp0.opcode), rxrsp0.resp,
                    rxrsp0.fwd_state);
      if (valid1 && rxrsp1.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED})
        note_answer(rxrsp1.src_id, rxrsp1.txn_id, answer_kind(rxrsp1.opcode), rxrsp1.resp,
                    rxrsp1.fwd_state);

      if (rxdat_flitv) begin
        case (rxdat.opcode)
          DAT_SNP_RESP_DATA: note_answer(rxdat.src_id, rxdat.txn_id, ANS_DATA, rxdat.resp, RESP_I);
          DAT_SNP_RESP_DATA_PTL:
          note_answer(rxdat.src_id, rxdat.txn_id, ANS_PTL, rxdat.resp, RESP_I);
          DAT_COPY_BACK_WR_DATA: begin
            if (wb_by_dbid.exists(int'(rxdat.txn_id))) begin
              write_backs.delete(wb_by_dbid[int'(rxdat.txn_id)]);
              wb_by_dbid.delete(int'(rxdat.txn_id));
            end
          end
          default: ;
        endcase
        if (rxdat.opcode != DAT_LCRD_RETURN) begin
          if (rxdat.resp_err == RESP_ERR_DERR) data_error_cov.sample(DERR_REQ_DATA);
          if (rxdat.poison != '0) data_error_cov.sample(POISON_REQ_DATA);
        end
      end
    end
  end

  // ===========================================================================
  // Memory port
  // ===========================================================================
  req_flit_t mem_txreq;
  rsp_flit_t mem_rxrsp;
  dat_flit_t mem_rxdat;
  assign mem_txreq = req_flit_t'(mem_txreq_flit);
  assign mem_rxrsp = rsp_flit_t'(mem_rxrsp_flit);
  assign mem_rxdat = dat_flit_t'(mem_rxdat_flit);

  // DMT reads carry the granted state, and the SN-F's injected error is seen
  // only at the requester, so it is taken from the DMT read that it answers
  int dmt_reads[int];

  always @(posedge clk) begin
    if (rst_n && mem_txreq_flitv && mem_txreq.opcode == REQ_READ_NO_SNP) begin
      if (mem_txreq.return_nid != node_id) begin
        int key;
        key = req_key(mem_txreq.return_nid, mem_txreq.return_txn_id);
        note_grant(key, mem_txreq.dmt_resp);
        note_resp_err(key, mem_txreq.dmt_resp_err);
        dmt_reads[int'(mem_txreq.txn_id)] = key;
        if (fallback.exists(int'(mem_txreq.txn_id))) dct_cov.sample(DCT_FALLBACK_DMT);
      end else if (fallback.exists(int'(mem_txreq.txn_id))) begin
        dct_cov.sample(DCT_FALLBACK_HOME_READ);
      end
      if (mem_txreq.return_nid != node_id) fallback.delete(int'(mem_txreq.txn_id));
    end
    if (rst_n && mem_rxrsp_flitv && mem_rxrsp.opcode == RSP_COMP) begin
      if (mem_rxrsp.resp_err == RESP_ERR_DERR) data_error_cov.sample(DERR_MEM_WRITE);
      if (mem_rxrsp.resp_err == RESP_ERR_NDERR) data_error_cov.sample(NDERR_MEM_WRITE);
    end
    if (rst_n && mem_rxdat_flitv && mem_rxdat.opcode == DAT_COMP_DATA) begin
      if (mem_rxdat.resp_err == RESP_ERR_DERR) data_error_cov.sample(DERR_MEM_READ);
      if (mem_rxdat.resp_err == RESP_ERR_NDERR) data_error_cov.sample(NDERR_MEM_READ);
      if (mem_rxdat.poison != '0) data_error_cov.sample(POISON_MEM_DATA);
    end
  end

  // ===========================================================================
  // Reads over a valid victim
  // ===========================================================================
  // A back-invalidation is tied to a request only when that request is the one
  // open allocating request of the filter set that arrived at least MISS_LEAD
  // cycles before the first snoop, so sets with two candidates are not sampled.
  // A home-bound read is paired with the closest unpaired back-invalidation of
  // its set, because the two may leave a few cycles apart under backpressure,
  // and the pair is kept only if the CompData names the request of that
  // back-invalidation.
  localparam int     SET_BITS    = $clog2(SF_SETS);
  localparam longint MISS_LEAD   = 6;
  localparam longint PAIR_WINDOW = 32;

  typedef struct {
    line_t  line;
    int     set;
    longint first;
    int     sent;
    int     answered;
    longint last_answer;
    bit     dirty;
    bit     owner_known;
    int     cause;
    int     reader;
    bit     closed;
  } victim_t;

  typedef struct {
    line_t                 line;
    int                    set;
    longint                sent;
    int                    victim;
    int                    data_flits;
    longint                data_at;
    logic [RESP_ERR_W-1:0] mem_err;
  } early_read_t;

  typedef struct {
    line_t  line;
    int     set;
    longint at;
  } alloc_t;

  victim_t     victims     [int];
  early_read_t early_reads [int];
  alloc_t      allocating  [int];
  int          answer_flits[int];

  // Filter set: low index bits XOR every index-wide slice of the tag
  function automatic int set_of(input line_t line);
    line_t rest;
    int    set;
    rest = line >> SET_BITS;
    set  = int'(line) & (SF_SETS - 1);
    while (rest != 0) begin
      set  = set ^ (int'(rest) & (SF_SETS - 1));
      rest = rest >> SET_BITS;
    end
    return set;
  endfunction

  function automatic bit is_victim_read(input int op);
    return op inside {OP_READ_SHARED, OP_READ_CLEAN, OP_READ_UNIQUE};
  endfunction

  function automatic int closest_gap(input longint a, input longint b);
    return int'((a > b) ? a - b : b - a);
  endfunction

  function automatic void start_victim(input int dbid, input line_t line);
    victim_t v;
    int      candidates;
    int      best;
    int      best_gap;
    v.line        = line;
    v.set         = set_of(line);
    v.first       = cycle;
    v.sent        = 0;
    v.answered    = 0;
    v.last_answer = -1;
    v.dirty       = 0;
    v.owner_known = 0;
    v.cause       = -1;
    v.reader      = -1;
    v.closed      = 0;

    candidates = 0;
    foreach (allocating[key]) begin
      if (allocating[key].set == v.set && allocating[key].line != line &&
          allocating[key].at + MISS_LEAD <= cycle) begin
        candidates++;
        v.cause = key;
      end
    end
    if (candidates != 1) v.cause = -1;

    // Early read that left ahead of this first snoop
    best     = -1;
    best_gap = PAIR_WINDOW + 1;
    foreach (early_reads[d]) begin
      if (early_reads[d].victim < 0 && early_reads[d].set == v.set &&
          early_reads[d].line != line && closest_gap(early_reads[d].sent, cycle) < best_gap) begin
        best     = d;
        best_gap = closest_gap(early_reads[d].sent, cycle);
      end
    end
    if (best >= 0) begin
      v.reader = best;
      early_reads[best].victim = dbid;
    end
    victims[dbid] = v;
  endfunction

  function automatic void start_early_read(input int dbid, input line_t line);
    early_read_t e;
    int          best;
    int          best_gap;
    e.line       = line;
    e.set        = set_of(line);
    e.sent       = cycle;
    e.victim     = -1;
    e.data_flits = 0;
    e.data_at    = -1;
    e.mem_err    = RESP_ERR_OK;

    // Back-invalidation of the set whose snoops are still unanswered
    best     = -1;
    best_gap = PAIR_WINDOW + 1;
    foreach (victims[b]) begin
      if (!victims[b].closed && victims[b].reader < 0 && victims[b].set == e.set &&
          victims[b].line != line && victims[b].sent > victims[b].answered &&
          victims[b].first <= cycle && closest_gap(victims[b].first, cycle) < best_gap) begin
        best     = b;
        best_gap = closest_gap(victims[b].first, cycle);
      end
    end
    if (best >= 0) begin
      e.victim = best;
      victims[best].reader = dbid;
    end
    early_reads[dbid] = e;
  endfunction

  // CompData from the home settles an early read
  function automatic void settle_early_read(input int key, input int dbid);
    early_read_t e;
    victim_t     v;
    if (!early_reads.exists(dbid)) return;
    e = early_reads[dbid];
    early_reads.delete(dbid);
    if (e.victim < 0 || !victims.exists(e.victim)) return;
    if (victims[e.victim].reader == dbid) victims[e.victim].reader = -1;
    v = victims[e.victim];
    if (v.cause != key || !requests.exists(key) || !is_victim_read(requests[key].op) ||
        requests[key].line != e.line)
      return;
    victims[e.victim].closed = 1;

    case (requests[key].op)
      OP_READ_SHARED: victim_read_cov.sample(VICTIM_READ_SHARED);
      OP_READ_CLEAN:  victim_read_cov.sample(VICTIM_READ_CLEAN);
      default:        victim_read_cov.sample(VICTIM_READ_UNIQUE);
    endcase
    if (v.dirty || v.owner_known) victim_read_cov.sample(VICTIM_OWNER);
    else if (v.sent > 1) victim_read_cov.sample(VICTIM_SHARERS);
    if (e.data_flits >= 2 && e.data_at < v.last_answer)
      victim_read_cov.sample(VICTIM_DATA_BEFORE_WAY);
    if (e.mem_err == RESP_ERR_DERR) victim_read_cov.sample(VICTIM_MEM_DERR);
    if (e.mem_err == RESP_ERR_NDERR) victim_read_cov.sample(VICTIM_MEM_NDERR);
  endfunction

  // A DMT read after the last answer of the request's own back-invalidation
  function automatic void settle_dmt_read(input int key);
    if (!requests.exists(key) || !is_victim_read(requests[key].op)) return;
    foreach (victims[b]) begin
      if (!victims[b].closed && victims[b].cause == key && victims[b].reader < 0 &&
          victims[b].sent > 0 && victims[b].answered == victims[b].sent &&
          victims[b].last_answer < cycle) begin
        victim_read_cov.sample(VICTIM_DMT_AFTER_WAY);
        victims[b].closed = 1;
      end
    end
  endfunction

  function automatic void note_victim_answer(input logic [TXNID_W-1:0] txn, input bit data,
                                             input bit last);
    int dbid;
    dbid = int'(txn);
    if (dbid < TRACKERS || !victims.exists(dbid) || victims[dbid].closed) return;
    victims[dbid].last_answer = cycle;
    if (data) victims[dbid].dirty = 1;
    if (last) victims[dbid].answered++;
  endfunction

  // One pass per cycle in a fixed order: requests, answers, snoops, memory
  // reads, memory data, then the flits that settle a request
  always @(posedge clk) begin
    if (!rst_n) begin
      victims.delete();
      early_reads.delete();
      allocating.delete();
      answer_flits.delete();
    end else begin

      // Allocating requests of RN-Fs
      if (rxreq_flitv && rxreq.opcode != REQ_LCRD_RETURN && rxreq.opcode != REQ_PCRD_RETURN) begin
        int key;
        int op;
        key = req_key(rxreq.src_id, rxreq.txn_id);
        op  = op_class(rxreq.opcode);
        allocating.delete(key);
        if (int'(rxreq.src_id) < NUM_RNF &&
            op inside {OP_READ_SHARED, OP_READ_CLEAN, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                       OP_MAKE_UNIQUE})
          allocating[key] = '{line: rxreq.addr[ADDR_W-1:6], set: set_of(
              rxreq.addr[ADDR_W-1:6]), at: cycle};
      end

      // Snoop answers to back-invalidations
      if (rxrsp0_flitv && rxrsp0.opcode == RSP_SNP_RESP)
        note_victim_answer(rxrsp0.txn_id, 0, 1);
      if (rxrsp1_flitv && rxrsp1.opcode == RSP_SNP_RESP)
        note_victim_answer(rxrsp1.txn_id, 0, 1);
      if (rxdat_flitv && rxdat.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL}) begin
        int flits;
        int key;
        key   = snoop_key(rxdat.src_id, rxdat.txn_id);
        flits = answer_flits.exists(key) ? answer_flits[key] + 1 : 1;
        if (flits == 2) answer_flits.delete(key);
        else answer_flits[key] = flits;
        note_victim_answer(rxdat.txn_id, 1, flits == 2);
      end

      // Back-invalidation snoops
      if (txsnp_flitv && txsnp.opcode == SNP_CLEAN_INVALID && int'(txsnp.txn_id) >= TRACKERS) begin
        int    dbid;
        line_t line;
        dbid = int'(txsnp.txn_id);
        line = txsnp.addr[ADDR_W-1:6];
        if (!victims.exists(dbid) || victims[dbid].closed || victims[dbid].line != line)
          start_victim(dbid, line);
        victims[dbid].sent++;
        if (known_unique.exists(line_key(int'(txsnp.tgt_id), line)))
          victims[dbid].owner_known = 1;
      end
      if (txsnp_flitv && txsnp.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD})
        allocating.delete(req_key(txsnp.fwd_nid, txsnp.fwd_txn_id));

      // Memory reads
      if (mem_txreq_flitv && mem_txreq.opcode == REQ_READ_NO_SNP) begin
        if (mem_txreq.return_nid == node_id) begin
          if (int'(mem_txreq.txn_id) < TRACKERS)
            start_early_read(int'(mem_txreq.txn_id), mem_txreq.addr[ADDR_W-1:6]);
        end else begin
          int key;
          key = req_key(mem_txreq.return_nid, mem_txreq.return_txn_id);
          settle_dmt_read(key);
          allocating.delete(key);
        end
      end

      // Memory data of home-bound reads
      if (mem_rxdat_flitv && mem_rxdat.opcode == DAT_COMP_DATA &&
          early_reads.exists(int'(mem_rxdat.txn_id))) begin
        int dbid;
        dbid = int'(mem_rxdat.txn_id);
        early_reads[dbid].data_flits++;
        if (early_reads[dbid].data_flits == 2) early_reads[dbid].data_at = cycle;
        if (mem_rxdat.resp_err != RESP_ERR_OK) early_reads[dbid].mem_err = mem_rxdat.resp_err;
      end

      // Completions
      if (txdat_flitv && txdat.opcode == DAT_COMP_DATA && txdat.data_id == DATA_ID_LOW) begin
        int key;
        key = req_key(txdat.tgt_id, txdat.txn_id);
        settle_early_read(key, int'(txdat.dbid));
        allocating.delete(key);
      end
      if (txrsp_flitv && txrsp.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP, RSP_RETRY_ACK})
        allocating.delete(req_key(txrsp.tgt_id, txrsp.txn_id));
    end
  end

  // ===========================================================================
  // RXRSP1 control bit
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready) begin
      // The bit takes effect only while the requester RX link is in STOP
      if (pwrite && paddr == REG_CTRL && link_state[LINK_REQ_RX] == 0)
        rsp1_mode_cov.sample(pwdata[CTRL_RXRSP1_EN]);
    end
  end

  // ===========================================================================
  // Link states, {REQ, ACK}
  // ===========================================================================
  int link_now[4];

  always_comb begin
    link_now[LINK_REQ_RX] = {rx_linkactivereq, rx_linkactiveack};
    link_now[LINK_REQ_TX] = {tx_linkactivereq, tx_linkactiveack};
    link_now[LINK_MEM_RX] = {mem_rx_linkactivereq, mem_rx_linkactiveack};
    link_now[LINK_MEM_TX] = {mem_tx_linkactivereq, mem_tx_linkactiveack};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (link_state[link]) link_state[link] = 0;
    end else begin
      foreach (link_state[link]) begin
        if (link_now[link] != link_state[link]) begin
          link_cov.sample(link, link_now[link], (link_state[link] << 2) | link_now[link]);
          link_state[link] = link_now[link];
        end
      end
    end
  end

endmodule
