// =============================================================================
// bh_tb_snf.svh : SN-F memory model on the memory port
// =============================================================================

class bh_tb_mem_op;
  req_flit_t       req;
  line_t           line;
  line_data_t      data;
  line_poison_t    poison;
  logic [1:0]      error;
  longint unsigned due;

  // Writes
  int              dbid;
  bit              split;
  int              comp_wait = -1;
  int              beats;
  bit [1:0]        halves_seen;
  line_mask_t      be;
endclass

class bh_tb_snf;
  bh_tb_cfg                    cfg;
  bh_tb_mesh                   mesh;
  bh_tb_link_ctl               ctl;
  bh_tb_chan_rx #(REQ_FLIT_W)  txreq;
  bh_tb_chan_rx #(DAT_FLIT_W)  txdat;
  bh_tb_chan_tx #(RSP_FLIT_W)  rxrsp;
  bh_tb_chan_tx #(DAT_FLIT_W)  rxdat;

  line_data_t      mem[line_t];
  line_poison_t    mem_poison[line_t];

  bh_tb_mem_op     reads[$];
  bh_tb_mem_op     line_order[line_t][$];
  bh_tb_mem_op     writes[int];
  rsp_flit_t       rsp_due[$];
  longint unsigned rsp_due_cycle[$];
  int              next_dbid;

  // DMT data towards requesters, at most dmt_rate flits per cycle
  dat_flit_t       dmt_out[$];
  int unsigned     dmt_out_peak;

  // ReadNoSnp requests and landed writes, for directed checks
  req_flit_t       read_log[$];
  bh_tb_mem_op     write_log[$];

  // Errors a directed test asks for on the next write or home-bound read of
  // a line: RespErr of the write's Comp, and the byte whose DataCheck bit is
  // flipped in the read data
  logic [1:0]      force_write_err[line_t];
  int              force_read_check[line_t];

  // Comp of the next write of a line sent this many cycles after its data
  // lands, and the cycle each line's last write Comp was due
  int              force_comp_delay[line_t];
  longint unsigned comp_due[line_t];

  // Statistics
  int unsigned     read_count;
  int unsigned     dmt_count;
  int unsigned     write_count;
  int unsigned     error_count_injected;

  function new(bh_tb_cfg cfg, bh_tb_mesh mesh, virtual bh_tb_link_if link_vif,
               virtual bh_tb_chan_if #(REQ_FLIT_W) txreq_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) txdat_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) rxdat_vif);
    this.cfg  = cfg;
    this.mesh = mesh;
    ctl   = new("mem port", link_vif);
    txreq = new("MEM TXREQ", txreq_vif);
    txdat = new("MEM TXDAT", txdat_vif);
    rxrsp = new("MEM RXRSP", rxrsp_vif);
    rxdat = new("MEM RXDAT", rxdat_vif);
    configure();
  endfunction

  function void configure();
    txreq.hold_pct  = cfg.mem_credit_hold_pct;
    txdat.hold_pct  = cfg.mem_credit_hold_pct;
    txreq.stall_pct = cfg.credit_stall_pct;
    txdat.stall_pct = cfg.credit_stall_pct;
    txreq.depth     = cfg.pick_depth();
    txdat.depth     = cfg.pick_depth();
    rxrsp.starve_limit = 64;
    rxdat.starve_limit = 64;
    rxrsp.gap_pct   = cfg.link_gap_pct;
    rxdat.gap_pct   = cfg.link_gap_pct;
  endfunction

  // The slice's reset drops every memory transaction but keeps the contents
  function void reset();
    ctl.reset();
    txreq.reset();
    txdat.reset();
    rxrsp.reset();
    rxdat.reset();
    reads.delete();
    line_order.delete();
    writes.delete();
    rsp_due.delete();
    rsp_due_cycle.delete();
    dmt_out.delete();
    next_dbid = 0;
    force_write_err.delete();
    force_read_check.delete();
    force_comp_delay.delete();
    cfg.forget_injected();
  endfunction

  // Writes that have their DBID but not their data
  function int writes_waiting_data();
    int count;
    count = 0;
    foreach (writes[id]) if (writes[id].beats < 2) count++;
    return count;
  endfunction

  function bit idle();
    return reads.size() == 0 && line_order.size() == 0 && writes.size() == 0 &&
           rsp_due.size() == 0 && dmt_out.size() == 0 && rxrsp.idle() && rxdat.idle();
  endfunction

  function line_data_t read_mem(line_t line);
    return mem.exists(line) ? mem[line] : mem_init(line);
  endfunction

  function line_poison_t read_poison(line_t line);
    return mem_poison.exists(line) ? mem_poison[line] : '0;
  endfunction

  // ===========================================================================
  // Per-cycle work
  // ===========================================================================
  function void sample();
    bit out_empty;
    bit in_back;
    out_empty = (rxrsp.credits == 0) && (rxdat.credits == 0);
    in_back   = (txreq.granted == 0) && (txdat.granted == 0);
    ctl.step(out_empty, in_back);
    txreq.sample(ctl.in_active());
    txdat.sample(ctl.in_active());
    rxrsp.sample(ctl.out_credit_ok(), ctl.out_first_deact());
    rxdat.sample(ctl.out_credit_ok(), ctl.out_first_deact());
  endfunction

  function void process();
    while (txreq.got.size() > 0) begin
      req_flit_t flit;
      flit = txreq.got.pop_front();
      if (flit.opcode == REQ_LCRD_RETURN) continue;
      if (!ctl.in_protocol_ok()) tb_error("MEM TXREQ: protocol flit after LINKACTIVEREQ dropped");
      receive_req(flit);
    end
    while (txdat.got.size() > 0) begin
      dat_flit_t flit;
      flit = txdat.got.pop_front();
      if (flit.opcode == DAT_LCRD_RETURN) continue;
      if (!ctl.in_protocol_ok()) tb_error("MEM TXDAT: protocol flit after LINKACTIVEREQ dropped");
      receive_dat(flit);
    end
    return_reads();
    release_responses();
    for (int k = 0; k < cfg.dmt_rate && dmt_out.size() > 0; k++) mesh.send(dmt_out.pop_front());
  endfunction

  function void drive();
    txreq.drive(ctl.in_run());
    txdat.drive(ctl.in_run());
    rxrsp.drive(ctl.out_run(), ctl.out_draining());
    rxdat.drive(ctl.out_run(), ctl.out_draining());
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  function void queue_rsp(logic [RSP_OPCODE_W-1:0] opcode, req_flit_t req, int dbid,
                          int delay, logic [RESP_ERR_W-1:0] resp_err = RESP_ERR_OK);
    rsp_flit_t flit;
    flit          = '0;
    flit.qos      = req.qos;
    flit.tgt_id   = req.src_id;
    flit.src_id   = NODEID_W'(cfg.snf_id);
    flit.txn_id   = req.txn_id;
    flit.opcode   = opcode;
    flit.dbid     = TXNID_W'(dbid);
    flit.resp_err = resp_err;
    rsp_due.push_back(flit);
    rsp_due_cycle.push_back(cycle + longint'(delay));
  endfunction

  function void release_responses();
    int i;
    i = 0;
    while (i < rsp_due.size()) begin
      if (rsp_due_cycle[i] <= cycle) begin
        rxrsp.push(rsp_due[i]);
        rsp_due.delete(i);
        rsp_due_cycle.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  function void receive_req(req_flit_t flit);
    bh_tb_mem_op op;
    line_t       line;

    line = flit.addr[ADDR_W-1:LINE_OFFSET_W];
    if (int'(flit.src_id) != cfg.home_id || int'(flit.tgt_id) != cfg.snf_id)
      tb_error($sformatf("MEM REQ: SrcID %0d TgtID %0d", flit.src_id, flit.tgt_id));
    if (flit.size != SIZE_64B || flit.addr[LINE_OFFSET_W-1:0] != '0)
      tb_error($sformatf("MEM REQ: Size %0d Addr %h", flit.size, flit.addr));

    if (cfg.zero_fields && (flit.allow_retry || flit.pcrd_type != '0 || flit.lpid != '0 || flit.excl ||
        flit.exp_comp_ack || flit.snp_me || flit.endian))
      tb_error($sformatf("MEM REQ: opcode %0h with unused fields set: %p", flit.opcode, flit));
    if (cfg.zero_fields && flit.opcode != REQ_READ_NO_SNP &&
        (flit.return_nid != '0 || flit.return_txn_id != '0 || flit.order != '0 ||
         flit.dmt_resp != '0 || flit.dmt_resp_err != '0))
      tb_error($sformatf("MEM REQ: write with read fields set: %p", flit));

    op      = new();
    op.req  = flit;
    op.line = line;

    case (flit.opcode)
      REQ_READ_NO_SNP: begin
        read_count++;
        read_log.push_back(flit);
        if (!(flit.order inside {ORDER_NONE, ORDER_RECEIPT}))
          tb_error($sformatf("MEM ReadNoSnp: Order %0d", flit.order));
        if (int'(flit.return_nid) == cfg.home_id) begin
          if (flit.return_txn_id != flit.txn_id || flit.dmt_resp != RESP_I ||
              flit.dmt_resp_err != RESP_ERR_OK)
            tb_error($sformatf("MEM home-bound ReadNoSnp: ReturnTxnID %0d TxnID %0d Resp %0d",
                               flit.return_txn_id, flit.txn_id, flit.dmt_resp));
        end else begin
          dmt_count++;
          if (!cfg.dmt_on) tb_error("MEM ReadNoSnp: DMT read while DMT is disabled");
          if (!mesh.by_node.exists(int'(flit.return_nid)))
            tb_error($sformatf("MEM ReadNoSnp: ReturnNID %0d is no requester", flit.return_nid));
          if (flit.dmt_resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR})
            tb_error($sformatf("MEM ReadNoSnp: DMT RespErr %0d", flit.dmt_resp_err));
        end
        if (flit.order == ORDER_RECEIPT) queue_rsp(RSP_READ_RECEIPT, flit, 0,
                                                   $urandom_range(4, 1));
        line_order[line].push_back(op);
        advance(line);
      end
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: begin
        write_count++;
        while (writes.exists(next_dbid)) next_dbid = (next_dbid + 1) % (1 << TXNID_W);
        op.dbid      = next_dbid;
        next_dbid    = (next_dbid + 1) % (1 << TXNID_W);
        op.split     = $urandom_range(99) < cfg.mem_comp_split_pct;
        op.error     = write_error(line);
        if (op.error != RESP_ERR_OK) op.split = $urandom_range(1);
        if (force_comp_delay.exists(line)) begin
          op.split     = 1;
          op.comp_wait = force_comp_delay[line];
          force_comp_delay.delete(line);
        end
        writes[op.dbid] = op;
        line_order[line].push_back(op);
        if (op.split) begin
          queue_rsp(RSP_DBID_RESP, flit, op.dbid, $urandom_range(6, 1));
        end else begin
          queue_rsp(RSP_COMP_DBID_RESP, flit, op.dbid, $urandom_range(6, 1), op.error);
          comp_due[line] = rsp_due_cycle[$];
          note_write_error(op);
        end
      end
      default: tb_error($sformatf("MEM REQ: opcode %0h not expected", flit.opcode));
    endcase
  endfunction

  // Requests to one line are performed in arrival order. A read takes the
  // contents when it reaches the head, and a write waits there for its data.
  function void advance(line_t line);
    while (line_order.exists(line) && line_order[line].size() > 0) begin
      bh_tb_mem_op op;
      op = line_order[line][0];
      if (op.req.opcode == REQ_READ_NO_SNP) begin
        start_read(op);
      end else if (op.beats == 2) begin
        land_write(op);
      end else begin
        return;
      end
      void'(line_order[line].pop_front());
      if (line_order[line].size() == 0) line_order.delete(line);
    end
  endfunction

  // A failed write still lands, so the end-of-test memory check holds. The
  // slice only has to log the failure and complete the transaction.
  function logic [1:0] write_error(line_t line);
    logic [1:0] forced;
    int         roll;
    if (force_write_err.exists(line)) begin
      forced = force_write_err[line];
      force_write_err.delete(line);
      return forced;
    end
    if (cfg.mem_wr_derr_pct + cfg.mem_wr_nderr_pct == 0) return RESP_ERR_OK;
    roll = $urandom_range(99);
    if (roll < int'(cfg.mem_wr_derr_pct)) return RESP_ERR_DERR;
    if (roll < int'(cfg.mem_wr_derr_pct + cfg.mem_wr_nderr_pct)) return RESP_ERR_NDERR;
    return RESP_ERR_OK;
  endfunction

  function void note_write_error(bh_tb_mem_op op);
    if (op.error == RESP_ERR_OK) return;
    error_count_injected++;
    cfg.note_injected(ERR_MEM_WRITE, cfg.snf_id, op.line);
  endfunction

  // Byte of a home-bound read whose DataCheck bit is flipped, or -1
  function int read_check_byte(bh_tb_mem_op op);
    int found;
    found = -1;
    if (int'(op.req.return_nid) != int'(op.req.src_id) || op.error != RESP_ERR_OK) return found;
    if (force_read_check.exists(op.line)) begin
      found = force_read_check[op.line];
      force_read_check.delete(op.line);
    end else if (cfg.mem_data_check_pct > 0 && $urandom_range(99) < cfg.mem_data_check_pct) begin
      found = $urandom_range(LINE_BYTES - 1);
    end
    if (found >= 0) begin
      error_count_injected++;
      cfg.note_injected(ERR_MEM_DATA_CHECK, cfg.snf_id, op.line);
    end
    return found;
  endfunction

  // Contents are taken when the read is ordered, then returned after the latency
  function void start_read(bh_tb_mem_op op);
    int roll;
    op.data   = read_mem(op.line);
    op.poison = read_poison(op.line);
    op.error  = RESP_ERR_OK;
    roll      = $urandom_range(99);
    if (roll < int'(cfg.mem_derr_pct)) begin
      op.error = RESP_ERR_DERR;
      if (!cfg.mem_derr_no_poison)
        op.poison = op.poison | line_poison_t'(1 << $urandom_range(GRANULES - 1));
      error_count_injected++;
    end else if (roll < int'(cfg.mem_derr_pct + cfg.mem_nderr_pct)) begin
      op.error = RESP_ERR_NDERR;
      error_count_injected++;
    end
    op.due = cycle + $urandom_range(cfg.mem_lat_max, cfg.mem_lat_min);
    reads.push_back(op);
  endfunction

  function void return_reads();
    int i;
    i = 0;
    while (i < reads.size()) begin
      if (reads[i].due <= cycle) begin
        send_read_data(reads[i]);
        reads.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // CompData goes to ReturnNID with the fields the home put in the request
  function void send_read_data(bh_tb_mem_op op);
    int bad_byte;
    bad_byte = read_check_byte(op);
    for (int half = 0; half < 2; half++) begin
      dat_flit_t flit;
      flit            = '0;
      flit.qos        = op.req.qos;
      flit.tgt_id     = op.req.return_nid;
      flit.src_id     = NODEID_W'(cfg.snf_id);
      flit.txn_id     = op.req.return_txn_id;
      flit.home_nid   = op.req.src_id;
      flit.opcode     = DAT_COMP_DATA;
      flit.resp       = op.req.dmt_resp;
      flit.resp_err   = (op.error != RESP_ERR_OK) ? op.error : op.req.dmt_resp_err;
      flit.dbid       = op.req.txn_id;
      flit.data_id    = (half != 0) ? DATA_ID_HIGH : DATA_ID_LOW;
      flit.be         = '1;
      flit.data       = op.data[half*DATA_W+:DATA_W];
      flit.data_check = data_check_gen(flit.data);
      flit.poison     = op.poison[half*POISON_W+:POISON_W];
      if (bad_byte >= 0 && bad_byte / BE_W == half)
        flit.data_check[bad_byte%BE_W] = ~flit.data_check[bad_byte%BE_W];
      if (int'(op.req.return_nid) == int'(op.req.src_id)) rxdat.push(flit);
      else dmt_out.push_back(flit);
    end
    if (dmt_out.size() > dmt_out_peak) dmt_out_peak = dmt_out.size();
  endfunction

  // ===========================================================================
  // Write data
  // ===========================================================================
  function void receive_dat(dat_flit_t flit);
    bh_tb_mem_op op;
    bit          half;

    if (flit.opcode != DAT_NON_COPY_BACK_WR_DATA) begin
      tb_error($sformatf("MEM DAT: opcode %0h not expected", flit.opcode));
      return;
    end
    if (!writes.exists(int'(flit.txn_id))) begin
      tb_error($sformatf("MEM DAT: TxnID %0d is no open write", flit.txn_id));
      return;
    end
    op   = writes[int'(flit.txn_id)];
    half = (flit.data_id == DATA_ID_HIGH);
    if (int'(flit.src_id) != cfg.home_id || int'(flit.tgt_id) != cfg.snf_id)
      tb_error($sformatf("MEM DAT: SrcID %0d TgtID %0d", flit.src_id, flit.tgt_id));
    if (op.beats == 0 && half)
      tb_error($sformatf("MEM DAT: upper half of write %0d sent first", op.dbid));
    if (!(flit.data_id inside {DATA_ID_LOW, DATA_ID_HIGH}) || op.halves_seen[half])
      tb_error($sformatf("MEM DAT: DataID %0d for write %0d", flit.data_id, op.dbid));
    if (op.req.opcode == REQ_WRITE_NO_SNP_FULL && flit.be != '1)
      tb_error($sformatf("MEM DAT: WriteNoSnpFull line %h with BE %h", op.line, flit.be));
    // DataCheck covers every byte, enabled or not
    for (int b = 0; b < BE_W; b++) begin
      if (flit.be[b] && (^flit.data[b*8+:8] === 1'bx))
        tb_error($sformatf("MEM DAT: unknown data in line %h byte %0d", op.line, half*BE_W + b));
      else if (flit.data_check[b] !== ~(^flit.data[b*8+:8]))
        tb_error($sformatf("MEM DAT: DataCheck mismatch in line %h byte %0d", op.line,
                           half*BE_W + b));
    end

    op.halves_seen[half]               = 1'b1;
    op.be[half*BE_W+:BE_W]             = flit.be;
    op.data[half*DATA_W+:DATA_W]       = flit.data;
    op.poison[half*POISON_W+:POISON_W] = flit.poison;
    op.beats++;
    if (op.beats == 2) advance(op.line);
  endfunction

  function void land_write(bh_tb_mem_op op);
    line_data_t   bits;
    line_poison_t poison;
    bits         = mask_bits(op.be);
    mem[op.line] = (read_mem(op.line) & ~bits) | (op.data & bits);
    poison       = read_poison(op.line);
    for (int g = 0; g < GRANULES; g++) if (op.be[g*8+:8] != '0) poison[g] = op.poison[g];
    mem_poison[op.line] = poison;
    write_log.push_back(op);
    if (write_log.size() > 256) void'(write_log.pop_front());
    if (op.split) begin
      queue_rsp(RSP_COMP, op.req, op.dbid, (op.comp_wait >= 0) ? op.comp_wait
                                                                : $urandom_range(10, 2), op.error);
      comp_due[op.line] = rsp_due_cycle[$];
      note_write_error(op);
    end
    writes.delete(op.dbid);
  endfunction

endclass
