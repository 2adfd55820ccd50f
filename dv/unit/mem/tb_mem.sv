// =============================================================================
// tb_mem.sv : memory and data path unit testbench
// =============================================================================

module tb_mem;
  import bh_pkg::*;

  parameter int ENTRIES = RED_TRACKERS + RED_BI_ENTRIES;
  localparam int IDX_W = $clog2(ENTRIES);
  localparam int DATA_LINES = RED_DATA_LINES;
  localparam int RESERVED = 2;

  localparam logic [NODEID_W-1:0] HOME_ID = 7'd100;
  localparam logic [NODEID_W-1:0] SNF_ID = 7'd101;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [GRANULES-1:0] line_poison_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  bh_mem_if #(.IDX_W(IDX_W)) mem ();
  bh_dat_if #(.IDX_W(IDX_W)) dat ();
  bh_dat_chan_if rxdat ();
  bh_dat_chan_if txdat ();
  bh_req_chan_if mem_txreq ();
  bh_dat_chan_if mem_txdat ();
  bh_rsp_chan_if mem_rxrsp ();
  bh_dat_chan_if mem_rxdat ();
  bh_err_if err ();

  assign rxdat.ready = 1'b1;

  bh_datapath #(
      .ENTRIES   (ENTRIES),
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (HOME_ID),
      .snf_node_id(SNF_ID),
      .mem        (mem.memory),
      .dat        (dat.datapath),
      .rxdat      (rxdat.mon),
      .txdat      (txdat.src),
      .mem_txreq  (mem_txreq.src),
      .mem_txdat  (mem_txdat.src),
      .mem_rxrsp  (mem_rxrsp.dst),
      .mem_rxdat  (mem_rxdat.dst),
      .err        (err.src)
  );

  // ===========================================================================
  // Run control
  // ===========================================================================
  string test_name;
  int    stall_pct;
  int    watchdog;
  int    cycle;
  int    flows;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("BP=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 200000;
    if (!$value$plusargs("FLOWS=%d", flows)) flows = 300;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
    end
  end

  function automatic int urand(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // ===========================================================================
  // Reference model of the buffer lines, by entry
  // ===========================================================================
  line_data_t   model_data  [ENTRIES];
  line_mask_t   model_valid [ENTRIES];
  line_poison_t model_poison[ENTRIES];

  function automatic bit is_req_write(input logic [DAT_OPCODE_W-1:0] opcode);
    return opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA,
                          DAT_NCB_WR_DATA_COMP_ACK};
  endfunction

  // Folds one received flit into the entry's model line. Memory data that
  // carries NDERR fills no byte.
  function automatic void model_apply(input int idx, input dat_flit_t flit, input bit from_mem);
    int          half = flit.data_id[1];
    logic [31:0] offered = from_mem ? {32{flit.resp_err != RESP_ERR_NDERR}} : flit.be;
    logic [31:0] check_bad = (data_check_gen(flit.data) ^ flit.data_check) & offered;
    bit          overwrite = !from_mem && is_req_write(flit.opcode);
    for (int granule = 0; granule < 4; granule++) begin
      int line_granule = half * 4 + granule;
      bit  bad = flit.poison[granule] || (flit.resp_err == RESP_ERR_DERR)
          || (check_bad[granule*8+:8] != 0);
      int written = 0;
      for (int byte_idx = granule * 8; byte_idx < granule * 8 + 8; byte_idx++) begin
        int line_byte = half * 32 + byte_idx;
        if (offered[byte_idx] && (overwrite || !model_valid[idx][line_byte])) begin
          model_data[idx][line_byte*8+:8] = flit.data[byte_idx*8+:8];
          model_valid[idx][line_byte] = 1'b1;
          written++;
        end
      end
      if (overwrite && written == 8) begin
        model_poison[idx][line_granule] = bad;
      end else if (written > 0 && bad) begin
        model_poison[idx][line_granule] = 1'b1;
      end
    end
  endfunction

  function automatic line_data_t model_visible(input int idx);
    line_data_t data;
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      data[byte_idx*8+:8] = model_valid[idx][byte_idx] ? model_data[idx][byte_idx*8+:8] : 8'h00;
    end
    return data;
  endfunction

  // ===========================================================================
  // Memory model of the SN-F
  // ===========================================================================
  line_data_t mem_lines[logic [LINE_ADDR_W-1:0]];

  function automatic line_data_t mem_read(input logic [LINE_ADDR_W-1:0] line);
    line_data_t data;
    if (mem_lines.exists(line)) return mem_lines[line];
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      data[word*32+:32] = {line[23:0], 8'(word)} ^ 32'h5A3C_9617;
    end
    return data;
  endfunction

  // ===========================================================================
  // Error and event bookkeeping
  // ===========================================================================
  // Memory responses and the buffer write port each give at most one event
  // per cycle
  typedef enum int {
    PORT_ANY,
    PORT_WRITE,
    PORT_RSP
  } err_port_e;

  typedef struct packed {
    err_type_e           kind;
    logic [NODEID_W-1:0] src;
    logic [ADDR_W-1:0]   addr;
    err_port_e           port;
  } err_exp_t;

  int       errors;
  err_exp_t err_expected   [$];
  int       count_double;
  int       count_cd_flits;
  int       count_wr_flits;
  int       count_events;
  int       count_errs;
  int       count_held     [string];

  // Cycles in which each input of the data path held its source off
  always @(posedge clk) begin
    if (rst_n) begin
      if (dat.la_valid && !dat.la_ready) count_held["la"]++;
      if (dat.cd_valid && !dat.cd_ready) count_held["cd"]++;
      if (mem.req_valid && !mem.req_ready) count_held["req"]++;
      if (mem_rxrsp.valid && !mem_rxrsp.ready) count_held["mem_rxrsp"]++;
      if (mem_rxdat.valid && !mem_rxdat.ready) count_held["mem_rxdat"]++;
      if (txdat.valid && !txdat.ready) count_held["txdat"]++;
      if (mem_txdat.valid && !mem_txdat.ready) count_held["mem_txdat"]++;
      if (mem_txreq.valid && !mem_txreq.ready) count_held["mem_txreq"]++;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  function automatic void expect_err(input err_type_e kind, input logic [NODEID_W-1:0] src,
                                     input logic [ADDR_W-1:0] addr,
                                     input err_port_e port = PORT_WRITE);
    err_expected.push_back('{kind: kind, src: src, addr: addr, port: port});
  endfunction

  // Removes the oldest expected event that matches, of any source and
  // address when exact is clear
  function automatic bit take_err(input err_type_e kind, input logic [NODEID_W-1:0] src,
                                  input logic [ADDR_W-1:0] addr, input bit exact,
                                  input err_port_e port);
    foreach (err_expected[i]) begin
      if (err_expected[i].kind == kind && (port == PORT_ANY || err_expected[i].port == port)
          && (!exact || (err_expected[i].src == src && err_expected[i].addr == addr))) begin
        err_expected.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The captured event is the one of lowest type, and at most two events
  // (write port and response port) come in one cycle.
  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      int        kinds;
      err_type_e lowest;
      err_type_e other;
      kinds  = $countones(err.type_mask);
      lowest = ERR_NONE;
      for (int t = ERR_TYPES - 1; t >= 0; t--) begin
        if (err.type_mask[t]) lowest = err_type_e'(t);
      end
      if (err.count == 0 || err.count > 2 || kinds == 0 || kinds > int'(err.count)) begin
        fail($sformatf("error count %0d with type mask %b", err.count, err.type_mask));
      end
      if (err.err_type != lowest) begin
        fail($sformatf(
             "captured error %s is not the lowest of mask %b", err.err_type.name(), err.type_mask));
      end
      // A response event is always captured when it comes with another
      if (!take_err(
              err.err_type, err.src_id, err.addr, 1'b1, (err.count == 2) ? PORT_RSP : PORT_ANY
          )) begin
        fail($sformatf(
             "unexpected error %s from %0d address %0h", err.err_type.name(), err.src_id, err.addr
             ));
      end
      if (err.count == 2) begin
        other = err.err_type;
        for (int t = 0; t < ERR_TYPES; t++) begin
          if (err.type_mask[t] && err_type_e'(t) != err.err_type) other = err_type_e'(t);
        end
        if (!take_err(other, '0, '0, 1'b0, PORT_WRITE)) begin
          fail($sformatf("unexpected second error %s", other.name()));
        end
        count_double++;
      end
      count_errs += int'(err.count);
    end
  end

  // Tracker view of entry lines, read by the data path for error addresses
  logic [LINE_ADDR_W-1:0] entry_line[ENTRIES];
  bit                     line_owned[ENTRIES];

  assign dat.ea_line = (int'(dat.ea_idx) < ENTRIES) ? entry_line[dat.ea_idx] : '0;

  function automatic logic [ADDR_W-1:0] line_addr(input int idx);
    return {entry_line[idx], LINE_OFFSET_W'(0)};
  endfunction

  // An unknown DBID names its line only when the entry holds a data line
  function automatic logic [ADDR_W-1:0] unknown_addr(input int txn);
    if (txn < ENTRIES && line_owned[txn]) return line_addr(txn);
    return '0;
  endfunction

  // Completion events by entry
  bit        wd_expect     [ENTRIES];
  bit        wd_seen       [ENTRIES];
  dat_flit_t wd_last       [ENTRIES];
  resp_err_e wd_err        [ENTRIES];
  bit        rd_expect     [ENTRIES];
  bit        rd_seen       [ENTRIES];
  resp_err_e rd_err        [ENTRIES];
  bit        receipt_expect[ENTRIES];
  bit        receipt_seen  [ENTRIES];
  bit        comp_expect   [ENTRIES];
  bit        comp_seen     [ENTRIES];
  resp_err_e comp_err      [ENTRIES];
  bit        cd_expect     [ENTRIES];
  bit        cd_seen       [ENTRIES];

  always @(posedge clk) begin
    if (rst_n) begin
      count_events += int'(dat.wd_valid) + int'(mem.rd_done_valid) + int'(mem.receipt_valid)
          + int'(mem.wr_comp_valid) + int'(dat.cd_done_valid);
      if (dat.wd_valid) begin
        if (!wd_expect[dat.wd_idx]) begin
          fail($sformatf("unexpected wd for entry %0d", dat.wd_idx));
        end else if (dat.wd_opcode != wd_last[dat.wd_idx].opcode
                     || dat.wd_resp != wd_last[dat.wd_idx].resp
                     || dat.wd_resp_err != wd_err[dat.wd_idx]) begin
          fail($sformatf(
               "wd fields of entry %0d: %s %0d %s",
               dat.wd_idx,
               dat.wd_opcode.name(),
               dat.wd_resp,
               dat.wd_resp_err.name()
               ));
        end
        wd_expect[dat.wd_idx] = 1'b0;
        wd_seen[dat.wd_idx]   = 1'b1;
      end
      if (mem.rd_done_valid) begin
        if (!rd_expect[mem.rd_done_idx]) begin
          fail($sformatf("unexpected rd_done for entry %0d", mem.rd_done_idx));
        end else if (mem.rd_done_resp_err != rd_err[mem.rd_done_idx]) begin
          fail($sformatf(
               "rd_done RespErr %s, expected %s",
               mem.rd_done_resp_err.name(),
               rd_err[mem.rd_done_idx].name()
               ));
        end
        rd_expect[mem.rd_done_idx] = 1'b0;
        rd_seen[mem.rd_done_idx]   = 1'b1;
      end
      if (mem.receipt_valid) begin
        if (!receipt_expect[mem.receipt_idx]) begin
          fail($sformatf("unexpected receipt for entry %0d", mem.receipt_idx));
        end
        receipt_expect[mem.receipt_idx] = 1'b0;
        receipt_seen[mem.receipt_idx]   = 1'b1;
      end
      if (mem.wr_comp_valid) begin
        if (!comp_expect[mem.wr_comp_idx]) begin
          fail($sformatf("unexpected wr_comp for entry %0d", mem.wr_comp_idx));
        end else if (mem.wr_comp_resp_err != comp_err[mem.wr_comp_idx]) begin
          fail($sformatf(
               "wr_comp RespErr %s, expected %s",
               mem.wr_comp_resp_err.name(),
               comp_err[mem.wr_comp_idx].name()
               ));
        end
        comp_expect[mem.wr_comp_idx] = 1'b0;
        comp_seen[mem.wr_comp_idx]   = 1'b1;
      end
      if (dat.cd_done_valid) begin
        if (!cd_expect[dat.cd_done_idx]) begin
          fail($sformatf("unexpected cd_done for entry %0d", dat.cd_done_idx));
        end
        cd_expect[dat.cd_done_idx] = 1'b0;
        cd_seen[dat.cd_done_idx]   = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Free line model
  // ===========================================================================
  // Readiness is checked against the count held in the cycle, and lines_spare
  // against the count of the cycle before, because the flag is registered.
  int lines_free;
  int lines_free_before;
  int lines_held           [ENTRIES];
  bit spare_checked;
  bit spare_before;
  int count_spare_rises;
  int count_spare_falls;
  int count_second_taken;
  int count_second_refused;
  int count_second_beside;
  int count_pairs;
  int count_early_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      lines_free    = DATA_LINES;
      spare_checked = 1'b0;
      foreach (lines_held[idx]) lines_held[idx] = 0;
    end else begin
      if (spare_checked) begin
        if (dat.lines_spare !== (lines_free_before >= DATA_LINES / 2)) begin
          fail($sformatf(
               "lines_spare %b, %0d free a cycle before", dat.lines_spare, lines_free_before));
        end
        if (dat.lines_spare && !spare_before) count_spare_rises++;
        if (!dat.lines_spare && spare_before) count_spare_falls++;
      end
      if (dat.la_second_valid && dat.la_second_ready !== (lines_free > RESERVED + 1)) begin
        fail($sformatf("la_second_ready %b with %0d lines free", dat.la_second_ready, lines_free));
      end
      if (dat.la_valid && !dat.la_pair
          && dat.la_ready !== (lines_free > (dat.la_reserved ? 0 : RESERVED))) begin
        fail($sformatf(
             "la_ready %b, reserved %b, %0d lines free", dat.la_ready, dat.la_reserved, lines_free
             ));
      end
      if (dat.la_second_valid && dat.la_valid && dat.la_pair) begin
        fail("second allocation offered beside a pair");
      end
      spare_before      = dat.lines_spare;
      spare_checked     = 1'b1;
      lines_free_before = lines_free;

      // Transfers of the cycle
      if (dat.la_valid && dat.la_ready) begin
        if (lines_held[dat.la_idx] != 0) begin
          fail($sformatf("entry %0d given a second line", dat.la_idx));
        end
        lines_held[dat.la_idx] = dat.la_pair ? 2 : 1;
        lines_free -= lines_held[dat.la_idx];
        if (dat.la_pair) count_pairs++;
      end
      if (dat.la_second_valid && dat.la_second_ready) begin
        if (lines_held[dat.la_second_idx] != 0) begin
          fail($sformatf("entry %0d given a second line", dat.la_second_idx));
        end
        lines_held[dat.la_second_idx] = 1;
        lines_free--;
        count_second_taken++;
        if (dat.la_valid) count_second_beside++;
      end else if (dat.la_second_valid) begin
        count_second_refused++;
      end
      if (dat.lf_valid) begin
        if (lines_held[dat.lf_idx] == 0) fail($sformatf("entry %0d frees no line", dat.lf_idx));
        lines_free += lines_held[dat.lf_idx];
        lines_held[dat.lf_idx] = 0;
      end
      if (lines_free < 0) fail("more lines taken than the buffer holds");
    end
  end

  // ===========================================================================
  // Output backpressure
  // ===========================================================================
  // hold_mem_txdat stands for a memory TX link that is down
  bit hold_mem_txdat = 1'b0;

  always @(negedge clk) begin
    txdat.ready     <= !chance(stall_pct);
    mem_txdat.ready <= !hold_mem_txdat && !chance(stall_pct);
    mem_txreq.ready <= !chance(stall_pct);
  end

  // ===========================================================================
  // Tracker-side drivers
  // ===========================================================================
  semaphore la_lock = new(1);
  semaphore lf_lock = new(1);
  semaphore cd_lock = new(1);
  semaphore req_lock = new(1);

  initial begin
    dat.la_valid        = 1'b0;
    dat.la_pair         = 1'b0;
    dat.la_second_valid = 1'b0;
    dat.la_second_idx   = '0;
    dat.at_valid        = 1'b0;
    dat.lf_valid        = 1'b0;
    dat.lf_second_valid = 1'b0;
    dat.lf_second_idx   = '0;
    dat.cd_valid        = 1'b0;
    mem.req_valid       = 1'b0;
    rxdat.valid         = 1'b0;
  end

  task automatic alloc_line(input int idx, input bit reserved, input bit pair = 1'b0);
    la_lock.get();
    entry_line[idx] = {$urandom(), $urandom()};
    line_owned[idx] = 1'b1;
    @(negedge clk);
    dat.la_valid    = 1'b1;
    dat.la_idx      = IDX_W'(idx);
    dat.la_reserved = reserved;
    dat.la_pair     = pair;
    do @(posedge clk); while (!dat.la_ready);
    model_valid[idx]  = '0;
    model_poison[idx] = '0;
    @(negedge clk);
    dat.la_valid = 1'b0;
    dat.la_pair  = 1'b0;
    la_lock.put();
  endtask

  task automatic free_line(input int idx);
    lf_lock.get();
    @(negedge clk);
    dat.lf_valid = 1'b1;
    dat.lf_idx = IDX_W'(idx);
    line_owned[idx] = 1'b0;
    @(negedge clk);
    dat.lf_valid = 1'b0;
    lf_lock.put();
  endtask

  // Requester RXDAT flits leave one per cycle in the order queued, and the
  // sender returns once its flit has been presented.
  typedef struct packed {
    dat_flit_t flit;
    bit        owned;
  } rx_item_t;

  rx_item_t rx_queue  [$];
  int       rx_pushed;
  int       rx_driven;

  task automatic send_rxdat(input dat_flit_t flit, input bit owned);
    int ticket = rx_pushed++;
    rx_queue.push_back('{flit: flit, owned: owned});
    while (rx_driven <= ticket) begin
      @(negedge clk);
      #1;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && rx_queue.size() != 0) begin
      rx_item_t item;
      item = rx_queue.pop_front();
      rxdat.valid = 1'b1;
      rxdat.flit = item.flit;
      if (item.owned) model_apply(int'(item.flit.txn_id), item.flit, 1'b0);
      rx_driven++;
    end else begin
      rxdat.valid = 1'b0;
    end
  end

  function automatic dat_flit_t make_flit(input dat_opcode_e opcode, input int src, input int txn,
                                          input int half, input logic [BE_W-1:0] be,
                                          input logic [DATA_W-1:0] data);
    dat_flit_t flit = '0;
    flit.tgt_id     = HOME_ID;
    flit.src_id     = NODEID_W'(src);
    flit.txn_id     = TXNID_W'(txn);
    flit.opcode     = opcode;
    flit.data_id    = half ? DATA_ID_HIGH : DATA_ID_LOW;
    flit.be         = be;
    flit.data       = data;
    flit.data_check = data_check_gen(data);
    return flit;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int word = 0; word < DATA_W / 32; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic logic [BE_W-1:0] random_be();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return {$urandom()};
      2: return {{16{1'b0}}, {16{1'b1}}};
      default: return {$urandom()} & {$urandom()};
    endcase
  endfunction

  // Memory request
  typedef struct packed {
    mem_kind_e              kind;
    logic [LINE_ADDR_W-1:0] line;
    logic [QOS_W-1:0]       qos;
    logic [NODEID_W-1:0]    return_nid;
    logic [TXNID_W-1:0]     return_txn_id;
    logic [RESP_W-1:0]      resp;
    resp_err_e              resp_err;
    logic                   receipt;
  } mem_req_t;

  mem_req_t issued_req[ENTRIES];
  bit       req_sent  [ENTRIES];

  task automatic present_mem_req(input int idx, input mem_req_t req);
    mem.req_valid         = 1'b1;
    mem.req_kind          = req.kind;
    mem.req_idx           = IDX_W'(idx);
    mem.req_line          = req.line;
    mem.req_qos           = req.qos;
    mem.req_return_nid    = req.return_nid;
    mem.req_return_txn_id = req.return_txn_id;
    mem.req_resp          = req.resp;
    mem.req_resp_err      = req.resp_err;
    mem.req_receipt       = req.receipt;
  endtask

  task automatic issue_mem_req(input int idx, input mem_req_t req);
    req_lock.get();
    issued_req[idx] = req;
    req_sent[idx]   = 1'b0;
    @(negedge clk);
    present_mem_req(idx, req);
    do @(posedge clk); while (!mem.req_ready);
    if (stall_pct == 0 && !(mem_txreq.valid && mem_txreq.flit.txn_id == TXNID_W'(idx))) begin
      fail($sformatf("request of entry %0d not presented in its accept cycle", idx));
    end
    @(negedge clk);
    mem.req_valid = 1'b0;
    req_lock.put();
    while (!req_sent[idx]) @(posedge clk);
  endtask

  // The usual allocation (none for a negative entry) and the second one in
  // one cycle. As in the tracker, the second is offered for that cycle only,
  // and the home-bound read of its entry, when asked for, goes out beside it
  // only if it is taken.
  task automatic alloc_both(input int usual, input bit reserved, input int second,
                            input bit read_now, input logic [LINE_ADDR_W-1:0] line,
                            input int error_pct, output bit taken);
    mem_req_t req;
    bit       usual_done = usual < 0;
    bit       req_driven = 1'b0;
    bit       req_done = 1'b1;
    la_lock.get();
    if (read_now) req_lock.get();
    if (usual >= 0) entry_line[usual] = {$urandom(), $urandom()};
    entry_line[second] = {$urandom(), $urandom()};
    @(negedge clk);
    dat.la_valid        = usual >= 0;
    dat.la_idx          = IDX_W'((usual < 0) ? 0 : usual);
    dat.la_reserved     = reserved;
    dat.la_pair         = 1'b0;
    dat.la_second_valid = 1'b1;
    dat.la_second_idx   = IDX_W'(second);
    #1;
    taken = dat.la_second_ready;
    if (read_now && taken) begin
      req = plan_home_read(second, line, error_pct);
      issued_req[second] = req;
      req_sent[second] = 1'b0;
      present_mem_req(second, req);
      req_driven = 1'b1;
      req_done   = 1'b0;
      count_early_reads++;
    end

    @(posedge clk);
    if (dat.la_second_ready !== taken) fail("la_second_ready changed within its cycle");
    if (taken) begin
      line_owned[second]   = 1'b1;
      model_valid[second]  = '0;
      model_poison[second] = '0;
    end
    forever begin
      if (!usual_done && dat.la_ready) begin
        usual_done          = 1'b1;
        line_owned[usual]   = 1'b1;
        model_valid[usual]  = '0;
        model_poison[usual] = '0;
      end
      if (!req_done && mem.req_ready) begin
        req_done = 1'b1;
        if (stall_pct == 0 && !(mem_txreq.valid && mem_txreq.flit.txn_id == TXNID_W'(second))) begin
          fail($sformatf("request of entry %0d not presented in its accept cycle", second));
        end
      end
      @(negedge clk);
      dat.la_second_valid = 1'b0;
      if (usual_done) dat.la_valid = 1'b0;
      if (req_driven && req_done) mem.req_valid = 1'b0;
      if (usual_done && req_done) break;
      @(posedge clk);
    end
    if (read_now) req_lock.put();
    la_lock.put();
  endtask

  // ===========================================================================
  // CompData check
  // ===========================================================================
  typedef struct packed {
    int                  idx;
    logic [NODEID_W-1:0] tgt_id;
    logic [TXNID_W-1:0]  txn_id;
    logic [RESP_W-1:0]   resp;
    resp_err_e           resp_err;
    logic [QOS_W-1:0]    qos;
    line_data_t          data;
    line_poison_t        poison;
  } cd_exp_t;

  cd_exp_t cd_queue[$];
  int      cd_half;

  task automatic send_comp_data(input int idx, input logic [NODEID_W-1:0] tgt,
                                input logic [TXNID_W-1:0] txn, input logic [RESP_W-1:0] resp,
                                input resp_err_e resp_err, input logic [QOS_W-1:0] qos,
                                input bit at_once = 1'b0);
    cd_exp_t expected;
    cd_lock.get();
    if (!at_once) @(negedge clk);
    dat.cd_valid    = 1'b1;
    dat.cd_idx      = IDX_W'(idx);
    dat.cd_tgt_id   = tgt;
    dat.cd_txn_id   = txn;
    dat.cd_resp     = resp;
    dat.cd_resp_err = resp_err;
    dat.cd_qos      = qos;
    do @(posedge clk); while (!dat.cd_ready);
    expected = '{
        idx: idx,
        tgt_id: tgt,
        txn_id: txn,
        resp: resp,
        resp_err: resp_err,
        qos: qos,
        data: model_visible(idx),
        poison: model_poison[idx]
    };
    cd_queue.push_back(expected);
    cd_expect[idx] = 1'b1;
    @(negedge clk);
    dat.cd_valid = 1'b0;
    cd_lock.put();
  endtask

  always @(posedge clk) begin
    if (rst_n && txdat.valid && txdat.ready) begin
      dat_flit_t flit;
      flit = txdat.flit;
      if (cd_queue.size() == 0) begin
        fail("CompData with no request");
      end else begin
        cd_exp_t exp;
        logic [DATA_W-1:0] data;
        exp  = cd_queue[0];
        data = exp.data[cd_half*DATA_W+:DATA_W];
        if (flit.opcode != DAT_COMP_DATA || flit.tgt_id != exp.tgt_id
            || flit.src_id != HOME_ID || flit.home_nid != HOME_ID
            || flit.txn_id != exp.txn_id || flit.dbid != TXNID_W'(exp.idx)
            || flit.resp != exp.resp || flit.resp_err != exp.resp_err || flit.qos != exp.qos
            || flit.data_id != (cd_half ? DATA_ID_HIGH : DATA_ID_LOW) || flit.be != '1) begin
          fail($sformatf("CompData header of entry %0d half %0d: %p", exp.idx, cd_half, flit));
        end
        if (flit.data != data) begin
          fail($sformatf(
               "CompData data of entry %0d half %0d: %h, expected %h",
               exp.idx,
               cd_half,
               flit.data,
               data
               ));
        end
        if (flit.poison != exp.poison[cd_half*4+:4]) begin
          fail($sformatf(
               "CompData poison of entry %0d half %0d: %b, expected %b",
               exp.idx,
               cd_half,
               flit.poison,
               exp.poison[cd_half*4+:4]
               ));
        end
        if (flit.data_check != data_check_gen(flit.data)) begin
          fail("CompData DataCheck wrong");
        end
        count_cd_flits++;
        if (cd_half == 1) void'(cd_queue.pop_front());
        cd_half = 1 - cd_half;
      end
    end
  end

  // ===========================================================================
  // SN-F model
  // ===========================================================================
  typedef enum int {
    WR_DBID_THEN_COMP,
    WR_COMP_DBID,
    WR_COMP_FIRST,
    WR_COMP_EARLY
  } wr_mode_e;

  typedef struct packed {
    int                     idx;
    logic [LINE_ADDR_W-1:0] line;
    bit                     partial;
    logic [QOS_W-1:0]       qos;
    line_data_t             data;
    line_mask_t             valid;
    line_poison_t           poison;
    int                     halves;
    wr_mode_e               mode;
    resp_err_e              comp_err;
  } snf_write_t;

  // Per-entry plans set by the flows before they issue a request
  wr_mode_e         plan_mode             [ENTRIES];
  resp_err_e        plan_comp_err         [ENTRIES];
  resp_err_e        plan_rd_err           [ENTRIES];
  bit         [3:0] plan_poison           [ENTRIES];
  int               plan_bad_byte         [ENTRIES];

  snf_write_t       snf_writes            [int];
  int               snf_dbid_next = 'h400;
  rsp_flit_t        snf_rsp_queue         [      $];
  dat_flit_t        snf_dat_queue         [      $];

  function automatic rsp_flit_t snf_rsp(input rsp_opcode_e opcode, input int txn, input int dbid,
                                        input resp_err_e resp_err);
    rsp_flit_t rsp = '0;
    rsp.tgt_id   = HOME_ID;
    rsp.src_id   = SNF_ID;
    rsp.txn_id   = TXNID_W'(txn);
    rsp.opcode   = opcode;
    rsp.resp_err = resp_err;
    rsp.dbid     = TXNID_W'(dbid);
    return rsp;
  endfunction

  int epoch;

  task automatic snf_serve(input req_flit_t req, input mem_req_t exp, input int started);
    int idx = int'(req.txn_id);
    repeat (urand(1, 12)) @(posedge clk);
    if (started != epoch) return;

    if (req.opcode == REQ_READ_NO_SNP) begin
      line_data_t data = mem_read(req.addr[ADDR_W-1:LINE_OFFSET_W]);
      if (exp.kind == MEM_READ_DMT) begin
        if (req.return_nid != exp.return_nid || req.return_txn_id != exp.return_txn_id
            || req.order != (exp.receipt ? ORDER_RECEIPT : ORDER_NONE)
            || req.dmt_resp != exp.resp || req.dmt_resp_err != exp.resp_err) begin
          fail($sformatf("DMT ReadNoSnp fields: %p", req));
        end
        if (req.order == ORDER_RECEIPT) begin
          snf_rsp_queue.push_back(snf_rsp(RSP_READ_RECEIPT, idx, 0, RESP_ERR_OK));
        end
      end else begin
        if (req.return_nid != HOME_ID || req.return_txn_id != req.txn_id
            || req.order != ORDER_NONE || req.dmt_resp != RESP_I
            || req.dmt_resp_err != RESP_ERR_OK) begin
          fail($sformatf("home ReadNoSnp fields: %p", req));
        end
        for (int half = 0; half < 2; half++) begin
          dat_flit_t flit = '0;
          flit.qos        = req.qos;
          flit.tgt_id     = HOME_ID;
          flit.src_id     = SNF_ID;
          flit.txn_id     = req.return_txn_id;
          flit.home_nid   = req.src_id;
          flit.opcode     = DAT_COMP_DATA;
          flit.resp_err   = plan_rd_err[idx];
          flit.dbid       = req.txn_id;
          flit.data_id    = half ? DATA_ID_HIGH : DATA_ID_LOW;
          flit.data       = data[half*DATA_W+:DATA_W];
          flit.data_check = data_check_gen(flit.data);
          flit.poison     = half ? plan_poison[idx] : 4'b0000;
          if (plan_bad_byte[idx] >= 0 && plan_bad_byte[idx] / 32 == half) begin
            flit.data_check[plan_bad_byte[idx]%32] ^= 1'b1;
          end
          snf_dat_queue.push_back(flit);
        end
      end
    end else begin
      snf_write_t write;
      int dbid = snf_dbid_next;
      snf_dbid_next = (snf_dbid_next == 'hFFF) ? 'h400 : snf_dbid_next + 1;
      write = '{
          idx: idx,
          line: req.addr[ADDR_W-1:LINE_OFFSET_W],
          partial: req.opcode == REQ_WRITE_NO_SNP_PTL,
          qos: req.qos,
          data: model_visible(idx),
          valid: model_valid[idx],
          poison: model_poison[idx],
          halves: 0,
          mode: plan_mode[idx],
          comp_err: plan_comp_err[idx]
      };
      snf_writes[dbid] = write;
      unique case (write.mode)
        WR_DBID_THEN_COMP: snf_rsp_queue.push_back(snf_rsp(RSP_DBID_RESP, idx, dbid, RESP_ERR_OK));
        WR_COMP_DBID: begin
          snf_rsp_queue.push_back(snf_rsp(RSP_COMP_DBID_RESP, idx, dbid, write.comp_err));
        end
        WR_COMP_FIRST: begin
          snf_rsp_queue.push_back(snf_rsp(RSP_COMP, idx, 0, write.comp_err));
          snf_rsp_queue.push_back(snf_rsp(RSP_DBID_RESP, idx, dbid, RESP_ERR_OK));
        end
        default: begin
          snf_rsp_queue.push_back(snf_rsp(RSP_DBID_RESP, idx, dbid, RESP_ERR_OK));
          snf_rsp_queue.push_back(snf_rsp(RSP_COMP, idx, 0, write.comp_err));
        end
      endcase
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && mem_txreq.valid && mem_txreq.ready) begin
      req_flit_t   req;
      int          idx;
      mem_req_t    exp;
      req_opcode_e opcode;
      req = mem_txreq.flit;
      idx = int'(req.txn_id);
      exp = issued_req[idx];
      opcode = (exp.kind inside {MEM_READ_DMT, MEM_READ_HOME}) ? REQ_READ_NO_SNP :
          (exp.kind == MEM_WRITE_FULL) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
      if (req.opcode != opcode || req.src_id != HOME_ID || req.tgt_id != SNF_ID
          || req.size != 3'd6 || req.addr != {exp.line, 6'b0} || req.qos != exp.qos
          || req.allow_retry || req.excl || req.exp_comp_ack) begin
        fail($sformatf("memory request of entry %0d: %p", idx, req));
      end
      req_sent[idx] = 1'b1;
      fork
        snf_serve(req, exp, epoch);
      join_none
    end
  end

  // Write data from the home
  always @(posedge clk) begin
    if (rst_n && mem_txdat.valid && mem_txdat.ready) begin
      dat_flit_t flit;
      int dbid;
      flit = mem_txdat.flit;
      dbid = int'(flit.txn_id);
      if (!snf_writes.exists(dbid)) begin
        fail($sformatf("write data with unknown DBID %0h", dbid));
      end else begin
        snf_write_t write;
        int half;
        logic [BE_W-1:0] be;
        line_data_t stored;
        write = snf_writes[dbid];
        half = flit.data_id[1];
        be = write.partial ? write.valid[half*32+:32] : '1;
        stored = mem_read(write.line);
        if (flit.opcode != DAT_NON_COPY_BACK_WR_DATA || flit.tgt_id != SNF_ID
            || flit.src_id != HOME_ID || flit.qos != write.qos || flit.be != be) begin
          fail($sformatf("write data header of entry %0d: %p", write.idx, flit));
        end
        if (flit.data != write.data[half*DATA_W+:DATA_W]) begin
          fail($sformatf(
               "write data of entry %0d half %0d: %h, expected %h",
               write.idx,
               half,
               flit.data,
               write.data[half*DATA_W+:DATA_W]
               ));
        end
        if (flit.poison != write.poison[half*4+:4]) begin
          fail($sformatf("write poison of entry %0d: %b", write.idx, flit.poison));
        end
        if (flit.data_check != data_check_gen(flit.data)) fail("write DataCheck wrong");
        for (int byte_idx = 0; byte_idx < BE_W; byte_idx++) begin
          if (flit.be[byte_idx]) begin
            stored[(half*32+byte_idx)*8+:8] = flit.data[byte_idx*8+:8];
          end
        end
        mem_lines[write.line] = stored;
        count_wr_flits++;
        write.halves++;
        if (write.halves == 2) begin
          if (write.mode == WR_DBID_THEN_COMP) begin
            snf_rsp_queue.push_back(snf_rsp(RSP_COMP, write.idx, 0, write.comp_err));
          end
          snf_writes.delete(dbid);
        end else begin
          snf_writes[dbid] = write;
        end
      end
    end
  end

  // Response and data channels toward the home
  initial begin
    mem_rxrsp.valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && snf_rsp_queue.size() != 0 && !chance(stall_pct)) begin
        mem_rxrsp.valid = 1'b1;
        mem_rxrsp.flit  = snf_rsp_queue.pop_front();
        do @(posedge clk); while (!mem_rxrsp.ready);
        @(negedge clk);
        mem_rxrsp.valid = 1'b0;
      end
    end
  end

  initial begin
    mem_rxdat.valid = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && snf_dat_queue.size() != 0 && !chance(stall_pct)) begin
        dat_flit_t flit;
        flit = snf_dat_queue.pop_front();
        mem_rxdat.valid = 1'b1;
        mem_rxdat.flit = flit;
        do @(posedge clk); while (!mem_rxdat.ready);
        model_apply(int'(flit.txn_id), flit, 1'b1);
        @(negedge clk);
        mem_rxdat.valid = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Flows
  // ===========================================================================
  function automatic logic [LINE_ADDR_W-1:0] flow_line(input int idx);
    return {LINE_ADDR_W'($urandom_range(1023)), IDX_W'(idx)};
  endfunction

  // Snoop data for part or all of the line, each half in random order
  task automatic send_snoop_data(input int idx, input bit partial);
    dat_opcode_e opcode;
    int first = urand(0, 1);
    if (partial) opcode = DAT_SNP_RESP_DATA_PTL;
    else if (chance(50)) opcode = DAT_SNP_RESP_DATA;
    else opcode = DAT_SNP_RESP_DATA_FWDED;
    for (int step = 0; step < 2; step++) begin
      int half = step ? 1 - first : first;
      dat_flit_t flit = make_flit(
          opcode, urand(0, 7), idx, half, partial ? random_be() : '1, random_data()
      );
      flit.resp = RESP_I_PD;
      send_rxdat(flit, 1'b1);
      repeat (urand(0, 2)) @(posedge clk);
    end
  endtask

  // Requester write data, with bad DataCheck, Poison and DERR by chance
  task automatic send_write_data(input int idx, input int error_pct);
    dat_opcode_e opcode;
    logic [RESP_W-1:0] resp = RESP_W'($urandom_range(7));
    resp_err_e merged = RESP_ERR_OK;
    int first = urand(0, 1);
    int kind = urand(0, 2);
    case (kind)
      0: opcode = DAT_COPY_BACK_WR_DATA;
      1: opcode = DAT_NON_COPY_BACK_WR_DATA;
      default: opcode = DAT_NCB_WR_DATA_COMP_ACK;
    endcase
    wd_expect[idx] = 1'b1;
    wd_seen[idx]   = 1'b0;
    for (int step = 0; step < 2; step++) begin
      int half = step ? 1 - first : first;
      int src = urand(0, 7);
      logic [BE_W-1:0] be = (opcode == DAT_COPY_BACK_WR_DATA) ? '1 : random_be();
      dat_flit_t flit = make_flit(opcode, src, idx, half, be, random_data());
      flit.resp = resp;
      if (chance(error_pct)) flit.poison = 4'($urandom());
      if (chance(error_pct)) flit.resp_err = RESP_ERR_DERR;
      if (chance(error_pct) && be != '0) begin
        int bad;
        do bad = urand(0, 31); while (!be[bad]);
        flit.data_check[bad] ^= 1'b1;
        expect_err(ERR_REQ_DATA_CHECK, NODEID_W'(src), line_addr(idx));
      end
      if (flit.resp_err > merged) merged = resp_err_e'(flit.resp_err);
      wd_last[idx] = flit;
      wd_err[idx]  = merged;
      send_rxdat(flit, 1'b1);
      repeat (urand(0, 3)) @(posedge clk);
    end
    while (!wd_seen[idx]) @(posedge clk);
  endtask

  function automatic mem_req_t plan_home_read(input int idx, input logic [LINE_ADDR_W-1:0] line,
                                              input int error_pct);
    mem_req_t req;
    int pick = urand(0, 99);
    plan_rd_err[idx]   = RESP_ERR_OK;
    plan_poison[idx]   = 4'b0000;
    plan_bad_byte[idx] = -1;
    if (pick < error_pct) plan_rd_err[idx] = RESP_ERR_DERR;
    else if (pick < 2 * error_pct) plan_rd_err[idx] = RESP_ERR_NDERR;
    else if (pick < 3 * error_pct) plan_poison[idx] = 4'($urandom());
    else if (pick < 4 * error_pct) plan_bad_byte[idx] = urand(0, 63);
    if (plan_bad_byte[idx] >= 0) expect_err(ERR_MEM_DATA_CHECK, SNF_ID, line_addr(idx));
    req = '{
        kind: MEM_READ_HOME,
        line: line,
        qos: QOS_W'($urandom()),
        return_nid: '0,
        return_txn_id: '0,
        resp: '0,
        resp_err: RESP_ERR_OK,
        receipt: 1'b0
    };
    rd_expect[idx] = 1'b1;
    rd_seen[idx] = 1'b0;
    rd_err[idx] = plan_rd_err[idx];
    return req;
  endfunction

  task automatic home_read(input int idx, input logic [LINE_ADDR_W-1:0] line, input int error_pct);
    mem_req_t req = plan_home_read(idx, line, error_pct);
    issue_mem_req(idx, req);
    while (!rd_seen[idx]) @(posedge clk);
  endtask

  task automatic dmt_read(input int idx);
    mem_req_t req;
    req = '{
        kind: MEM_READ_DMT,
        line: flow_line(idx),
        qos: QOS_W'($urandom()),
        return_nid: NODEID_W'(urand(0, 7)),
        return_txn_id: TXNID_W'($urandom()),
        resp: RESP_W'($urandom_range(7)),
        resp_err: resp_err_e'($urandom_range(1)),
        receipt: chance(50)
    };
    receipt_expect[idx] = req.receipt;
    receipt_seen[idx] = 1'b0;
    issue_mem_req(idx, req);
    if (req.receipt) while (!receipt_seen[idx]) @(posedge clk);
  endtask

  task automatic memory_write(input int idx, input logic [LINE_ADDR_W-1:0] line,
                              input int error_pct);
    mem_req_t req;
    bit full = (model_valid[idx] == '1) && chance(80);
    plan_mode[idx] = wr_mode_e'($urandom_range(3));
    plan_comp_err[idx] = chance(error_pct) ? RESP_ERR_DERR : RESP_ERR_OK;
    req = '{
        kind: full ? MEM_WRITE_FULL : MEM_WRITE_PTL,
        line: line,
        qos: QOS_W'($urandom()),
        return_nid: '0,
        return_txn_id: '0,
        resp: '0,
        resp_err: RESP_ERR_OK,
        receipt: 1'b0
    };
    comp_expect[idx] = 1'b1;
    comp_seen[idx] = 1'b0;
    comp_err[idx] = plan_comp_err[idx];
    issue_mem_req(idx, req);
    while (!comp_seen[idx]) @(posedge clk);
  endtask

  task automatic comp_data(input int idx);
    cd_seen[idx] = 1'b0;
    send_comp_data(idx, NODEID_W'(urand(0, 7)), TXNID_W'($urandom()), RESP_W'($urandom_range(7)),
                   resp_err_e'($urandom_range(3)), QOS_W'($urandom()));
    while (!cd_seen[idx]) @(posedge clk);
  endtask

  task automatic take_line(input int idx, input bit has_line);
    if (!has_line) alloc_line(idx, chance(20));
  endtask

  // One random flow on one entry, which may already hold its line
  task automatic run_flow(input int idx, input int error_pct, input bit has_line = 1'b0);
    logic [LINE_ADDR_W-1:0] line = flow_line(idx);
    int kind = has_line ? urand(1, 5) : $urandom_range(5);
    case (kind)
      0: dmt_read(idx);
      1: begin
        take_line(idx, has_line);
        home_read(idx, line, error_pct);
        comp_data(idx);
        free_line(idx);
      end
      2: begin
        take_line(idx, has_line);
        send_snoop_data(idx, 1'b1);
        home_read(idx, line, error_pct);
        if (chance(50)) send_snoop_data(idx, 1'b0);
        comp_data(idx);
        if (chance(50)) memory_write(idx, line, error_pct);
        free_line(idx);
      end
      3: begin
        take_line(idx, has_line);
        send_write_data(idx, error_pct);
        memory_write(idx, line, error_pct);
        free_line(idx);
      end
      4: begin
        take_line(idx, has_line);
        if (chance(50)) begin
          send_snoop_data(idx, chance(50));
          send_write_data(idx, error_pct);
        end else begin
          send_write_data(idx, error_pct);
          send_snoop_data(idx, chance(50));
        end
        memory_write(idx, line, error_pct);
        if (chance(50)) comp_data(idx);
        free_line(idx);
      end
      default: begin
        take_line(idx, has_line);
        send_write_data(idx, error_pct);
        comp_data(idx);
        free_line(idx);
      end
    endcase
  endtask

  // ===========================================================================
  // Atomics
  // ===========================================================================
  // The bytewise operations (CLR, EOR, SET and swap) are modelled here. The
  // arithmetic ones are covered by the ALU's own tests.
  semaphore at_lock = new(1);

  function automatic logic [7:0] atomic_byte(input logic [REQ_OPCODE_W-1:0] opcode,
                                             input logic [7:0] old_byte,
                                             input logic [7:0] operand_byte);
    if (opcode == REQ_ATOMIC_SWAP) return operand_byte;
    case (atomic_op_e'(opcode[ATOMIC_OP_W-1:0]))
      ATOMIC_CLR: return old_byte & ~operand_byte;
      ATOMIC_EOR: return old_byte ^ operand_byte;
      default:    return old_byte | operand_byte;
    endcase
  endfunction

  // Operand flits carry only the operand bytes and are not folded into the
  // line model, because they land in the entry's second line
  task automatic send_operand(input int idx, input logic [LINE_BYTES-1:0] lanes,
                              input line_data_t operand);
    int first = urand(0, 1);
    wd_expect[idx] = 1'b1;
    wd_seen[idx]   = 1'b0;
    for (int step = 0; step < 2; step++) begin
      int half = step ? 1 - first : first;
      dat_flit_t flit = make_flit(
          DAT_NON_COPY_BACK_WR_DATA,
          urand(
              0, 7
          ),
          idx,
          half,
          lanes[half*BE_W+:BE_W],
          operand[half*DATA_W+:DATA_W]
      );
      wd_last[idx] = flit;
      wd_err[idx]  = RESP_ERR_OK;
      send_rxdat(flit, 1'b0);
      repeat (urand(0, 3)) @(posedge clk);
    end
    while (!wd_seen[idx]) @(posedge clk);
  endtask

  task automatic run_atomic(input int idx);
    logic [LINE_ADDR_W-1:0] line = flow_line(idx);
    logic [REQ_OPCODE_W-1:0] opcode;
    logic [LINE_BYTES-1:0] lanes;
    line_data_t operand;
    line_data_t old_line;
    line_data_t new_line;
    line_data_t returned;
    int size = urand(0, 3);
    int offset = urand(0, 63) & ~((1 << size) - 1);
    bit operand_first;

    case (urand(
        0, 3
    ))
      0: opcode = REQ_ATOMIC_SWAP;
      1: opcode = REQ_ATOMIC_STORE + REQ_OPCODE_W'(ATOMIC_CLR);
      2: opcode = REQ_ATOMIC_LOAD + REQ_OPCODE_W'(ATOMIC_EOR);
      default: opcode = REQ_ATOMIC_STORE + REQ_OPCODE_W'(ATOMIC_SET);
    endcase
    lanes = '0;
    for (int b = 0; b < (1 << size); b++) lanes[offset+b] = 1'b1;
    for (int word = 0; word < LINE_BITS / 32; word++) operand[word*32+:32] = $urandom();
    for (int b = 0; b < LINE_BYTES; b++) if (!lanes[b]) operand[b*8+:8] = 8'h00;

    // Line from snoop data, memory or both, and the operand in any order
    alloc_line(idx, 1'b0, 1'b1);
    operand_first = chance(50);
    if (operand_first) send_operand(idx, lanes, operand);
    case (urand(
        0, 2
    ))
      0: send_snoop_data(idx, 1'b0);
      1: begin
        send_snoop_data(idx, 1'b1);
        home_read(idx, line, 0);
      end
      default: home_read(idx, line, 0);
    endcase
    if (!operand_first) send_operand(idx, lanes, operand);
    old_line = model_visible(idx);

    at_lock.get();
    @(negedge clk);
    dat.at_valid  = 1'b1;
    dat.at_idx    = IDX_W'(idx);
    dat.at_opcode = opcode;
    dat.at_size   = SIZE_W'(size);
    dat.at_offset = LINE_OFFSET_W'(offset);
    dat.at_endian = 1'($urandom_range(1));
    do @(posedge clk); while (!dat.at_ready);
    @(negedge clk);
    dat.at_valid = 1'b0;
    at_lock.put();
    do @(posedge clk); while (!(dat.at_done_valid && dat.at_done_idx == IDX_W'(idx)));

    // The line holds the result and the operand line the old value
    new_line = old_line;
    returned = '0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (lanes[b]) begin
        new_line[b*8+:8] = atomic_byte(opcode, old_line[b*8+:8], operand[b*8+:8]);
        returned[b*8+:8] = old_line[b*8+:8];
      end
    end
    model_data[idx]  = new_line;
    model_valid[idx] = '1;
    memory_write(idx, line, 0);
    if (!is_atomic_store_opcode(opcode)) begin
      model_data[idx] = returned;
      comp_data(idx);
    end
    free_line(idx);
  endtask

  function automatic bit is_atomic_store_opcode(input logic [REQ_OPCODE_W-1:0] opcode);
    return (opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_STORE;
  endfunction

  task automatic case_atomic();
    for (int round = 0; round < 40; round++) begin
      fork
        run_atomic(round % 8);
        run_flow(8 + round % 8, 0);
      join
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  task automatic case_reads();
    for (int round = 0; round < 8; round++) begin
      dmt_read(round);
    end
    for (int idx = 0; idx < 4; idx++) begin
      alloc_line(idx, 1'b0);
      home_read(idx, flow_line(idx), 0);
      comp_data(idx);
      free_line(idx);
    end
  endtask

  task automatic case_writes();
    for (int mode = 0; mode < 4; mode++) begin
      for (int partial = 0; partial < 2; partial++) begin
        int idx = mode * 2 + partial;
        logic [LINE_ADDR_W-1:0] line = flow_line(idx);
        mem_req_t req;
        alloc_line(idx, 1'b0);
        wd_expect[idx] = 1'b1;
        wd_seen[idx]   = 1'b0;
        for (int half = 0; half < 2; half++) begin
          dat_flit_t flit = make_flit(
              partial ? DAT_NON_COPY_BACK_WR_DATA : DAT_COPY_BACK_WR_DATA,
              3,
              idx,
              half,
              partial ? 32'h00FF_F00F : '1,
              random_data()
          );
          flit.resp = partial ? RESP_I : RESP_UD_PD;
          wd_last[idx] = flit;
          wd_err[idx] = RESP_ERR_OK;
          send_rxdat(flit, 1'b1);
        end
        while (!wd_seen[idx]) @(posedge clk);
        plan_mode[idx] = wr_mode_e'(mode);
        plan_comp_err[idx] = (mode == 1) ? RESP_ERR_NDERR : RESP_ERR_OK;
        req = '{
            kind: partial ? MEM_WRITE_PTL : MEM_WRITE_FULL,
            line: line,
            qos: 4'(mode),
            return_nid: '0,
            return_txn_id: '0,
            resp: '0,
            resp_err: RESP_ERR_OK,
            receipt: 1'b0
        };
        comp_expect[idx] = 1'b1;
        comp_seen[idx] = 1'b0;
        comp_err[idx] = plan_comp_err[idx];
        issue_mem_req(idx, req);
        while (!comp_seen[idx]) @(posedge clk);
        free_line(idx);

        // Read the line back through the buffer
        alloc_line(idx, 1'b0);
        home_read(idx, line, 0);
        if (model_data[idx] != mem_read(line)) fail("read back differs");
        comp_data(idx);
        free_line(idx);
      end
    end
  endtask

  // Requester bytes win whichever order they meet snoop and memory data
  task automatic case_merge();
    logic [DATA_W-1:0] req_data = random_data();
    logic [DATA_W-1:0] snp_data = random_data();
    for (int order = 0; order < 3; order++) begin
      int idx = order;
      logic [LINE_ADDR_W-1:0] line = flow_line(idx);
      dat_flit_t write_flit = make_flit(
          DAT_NON_COPY_BACK_WR_DATA, 2, idx, 0, 32'h0000_FFFF, req_data
      );
      dat_flit_t write_high = make_flit(DAT_NON_COPY_BACK_WR_DATA, 2, idx, 1, 32'h0, req_data);
      dat_flit_t snoop_flit = make_flit(DAT_SNP_RESP_DATA_PTL, 5, idx, 0, 32'h00FF_FF00, snp_data);
      alloc_line(idx, 1'b0);
      wd_expect[idx] = 1'b1;
      wd_seen[idx]   = 1'b0;
      wd_last[idx]   = write_high;
      wd_err[idx]    = RESP_ERR_OK;
      if (order == 0) begin
        send_rxdat(write_flit, 1'b1);
        send_rxdat(write_high, 1'b1);
        send_rxdat(snoop_flit, 1'b1);
        home_read(idx, line, 0);
      end else if (order == 1) begin
        send_rxdat(snoop_flit, 1'b1);
        home_read(idx, line, 0);
        send_rxdat(write_flit, 1'b1);
        send_rxdat(write_high, 1'b1);
      end else begin
        home_read(idx, line, 0);
        send_rxdat(snoop_flit, 1'b1);
        send_rxdat(write_high, 1'b1);
        send_rxdat(write_flit, 1'b1);
      end
      while (!wd_seen[idx]) @(posedge clk);
      for (int byte_idx = 0; byte_idx < 32; byte_idx++) begin
        logic [7:0] want;
        if (byte_idx < 16) want = req_data[byte_idx*8+:8];
        else if (byte_idx < 24 && order != 2) want = snp_data[byte_idx*8+:8];
        else want = mem_read(line) [byte_idx*8+:8];
        if (model_data[idx][byte_idx*8+:8] != want) fail($sformatf("merge order %0d", order));
      end
      comp_data(idx);
      free_line(idx);
    end
  endtask

  // Merged read whose memory read fails with NDERR
  task automatic case_merge_nderr();
    for (int order = 0; order < 2; order++) begin
      int idx = order;
      logic [LINE_ADDR_W-1:0] line = flow_line(idx);
      line_data_t old_line = mem_read(line);
      line_data_t new_line;
      logic [DATA_W-1:0] snp_data = random_data();
      dat_flit_t snoop_low = make_flit(DAT_SNP_RESP_DATA_PTL, 5, idx, 0, 32'h00FF_FF00, snp_data);
      dat_flit_t snoop_high = make_flit(DAT_SNP_RESP_DATA_PTL, 5, idx, 1, 32'h8000_0001, ~snp_data);
      snoop_low.resp  = RESP_I_PD;
      snoop_high.resp = RESP_I_PD;
      alloc_line(idx, 1'b0);

      // Snoop data ahead of the memory data and behind it
      if (order == 0) begin
        send_rxdat(snoop_low, 1'b1);
        send_rxdat(snoop_high, 1'b1);
      end
      plan_rd_err[idx]   = RESP_ERR_NDERR;
      plan_poison[idx]   = 4'b0000;
      plan_bad_byte[idx] = -1;
      rd_expect[idx]     = 1'b1;
      rd_seen[idx]       = 1'b0;
      rd_err[idx]        = RESP_ERR_NDERR;
      issue_mem_req(idx,
                    '{
                        kind: MEM_READ_HOME,
                        line: line,
                        qos: 4'd3,
                        return_nid: '0,
                        return_txn_id: '0,
                        resp: '0,
                        resp_err: RESP_ERR_OK,
                        receipt: 1'b0
                    });
      while (!rd_seen[idx]) @(posedge clk);
      if (order == 1) begin
        send_rxdat(snoop_high, 1'b1);
        send_rxdat(snoop_low, 1'b1);
        repeat (2) @(posedge clk);
      end
      comp_data(idx);

      // Partial write of the snooped bytes
      plan_mode[idx]     = WR_DBID_THEN_COMP;
      plan_comp_err[idx] = RESP_ERR_OK;
      comp_expect[idx]   = 1'b1;
      comp_seen[idx]     = 1'b0;
      comp_err[idx]      = RESP_ERR_OK;
      issue_mem_req(idx,
                    '{
                        kind: MEM_WRITE_PTL,
                        line: line,
                        qos: 4'd3,
                        return_nid: '0,
                        return_txn_id: '0,
                        resp: '0,
                        resp_err: RESP_ERR_OK,
                        receipt: 1'b0
                    });
      while (!comp_seen[idx]) @(posedge clk);
      free_line(idx);

      // Memory keeps every byte that no snoop supplied
      new_line = mem_read(line);
      for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
        logic [7:0] want;
        if (byte_idx >= 8 && byte_idx < 24) want = snp_data[byte_idx*8+:8];
        else if (byte_idx == 32 || byte_idx == 63) want = ~snp_data[(byte_idx-32)*8+:8];
        else want = old_line[byte_idx*8+:8];
        if (new_line[byte_idx*8+:8] != want) begin
          fail($sformatf(
               "NDERR merge order %0d byte %0d: %h, expected %h",
               order,
               byte_idx,
               new_line[byte_idx*8+:8],
               want
               ));
        end
      end
    end
  endtask

  // Memory write data held while the SN-F answers every write. Each DBIDResp
  // must still be taken, because memory RSP flits always drain.
  task automatic case_wdata_held();
    int count = 12;
    int waited = 0;
    bit all_sent;
    for (int idx = 0; idx < count; idx++) begin
      alloc_line(idx, 1'b0);
      send_write_data(idx, 0);
    end

    hold_mem_txdat = 1'b1;
    for (int idx = 0; idx < count; idx++) begin
      fork
        automatic int entry = idx;
        memory_write(entry, flow_line(entry), 0);
      join_none
    end
    do begin
      @(posedge clk);
      all_sent = 1'b1;
      for (int idx = 0; idx < count; idx++) all_sent &= req_sent[idx];
    end while (!all_sent);
    while ((snf_rsp_queue.size() != 0 || mem_rxrsp.valid) && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200) begin
      fail($sformatf(
           "memory RXRSP held behind write data: %0d responses waiting",
           snf_rsp_queue.size() + int'(mem_rxrsp.valid)
           ));
    end

    // Write data leaves once the link is back
    hold_mem_txdat = 1'b0;
    for (int idx = 0; idx < count; idx++) begin
      while (!comp_seen[idx]) @(posedge clk);
    end
    for (int idx = 0; idx < count; idx++) free_line(idx);
  endtask

  // DataCheck, Poison, DERR and NDERR on both ports
  task automatic case_errors();
    int idx = 0;
    logic [LINE_ADDR_W-1:0] line;
    for (int kind = 0; kind < 4; kind++) begin
      line = flow_line(idx);
      alloc_line(idx, 1'b0);
      plan_rd_err[idx]   = (kind == 0) ? RESP_ERR_DERR : (kind == 1) ? RESP_ERR_NDERR : RESP_ERR_OK;
      plan_poison[idx]   = (kind == 2) ? 4'b0101 : 4'b0000;
      plan_bad_byte[idx] = (kind == 3) ? 45 : -1;
      if (kind == 3) expect_err(ERR_MEM_DATA_CHECK, SNF_ID, line_addr(idx));
      rd_expect[idx] = 1'b1;
      rd_seen[idx]   = 1'b0;
      rd_err[idx]    = plan_rd_err[idx];
      issue_mem_req(idx,
                    '{
                        kind: MEM_READ_HOME,
                        line: line,
                        qos: 4'd1,
                        return_nid: '0,
                        return_txn_id: '0,
                        resp: '0,
                        resp_err: RESP_ERR_OK,
                        receipt: 1'b0
                    });
      while (!rd_seen[idx]) @(posedge clk);
      case (kind)
        0: if (model_poison[idx] != 8'hFF) fail("DERR did not poison every granule");
        1: if (model_poison[idx] != 8'h00) fail("NDERR poisoned data");
        2: if (model_poison[idx] != 8'h50) fail("memory Poison not kept");
        default: if (model_poison[idx] != 8'h20) fail("DataCheck error not poisoned");
      endcase
      comp_data(idx);
      plan_mode[idx]     = WR_COMP_DBID;
      plan_comp_err[idx] = RESP_ERR_OK;
      comp_expect[idx]   = 1'b1;
      comp_seen[idx]     = 1'b0;
      comp_err[idx]      = RESP_ERR_OK;
      issue_mem_req(idx,
                    '{
                        kind: MEM_WRITE_FULL,
                        line: line,
                        qos: 4'd2,
                        return_nid: '0,
                        return_txn_id: '0,
                        resp: '0,
                        resp_err: RESP_ERR_OK,
                        receipt: 1'b0
                    });
      while (!comp_seen[idx]) @(posedge clk);
      free_line(idx);
    end

    // Requester data with a bad check byte, then a whole-granule rewrite
    alloc_line(idx, 1'b0);
    begin
      dat_flit_t flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 6, idx, 1, '1, random_data());
      flit.data_check[9] ^= 1'b1;
      expect_err(ERR_REQ_DATA_CHECK, 7'd6, line_addr(idx));
      send_rxdat(flit, 1'b1);
      @(posedge clk);
      if (model_poison[idx] != 8'h20) fail("requester DataCheck error not poisoned");
      flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 6, idx, 1, 32'h0000_FF00, random_data());
      wd_expect[idx] = 1'b1;
      wd_seen[idx] = 1'b0;
      send_rxdat(flit, 1'b1);
      if (model_poison[idx] != 8'h00) fail("whole granule rewrite kept poison");
      flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 6, idx, 0, 32'h0000_0001, random_data());
      flit.poison = 4'b0001;
      wd_last[idx] = flit;
      wd_err[idx] = RESP_ERR_OK;
      send_rxdat(flit, 1'b1);
      while (!wd_seen[idx]) @(posedge clk);
      comp_data(idx);
    end
    free_line(idx);
  endtask

  // Flits, responses and requests that name nothing
  task automatic case_unknown();
    dat_flit_t flit;
    // No line owned
    flit = make_flit(DAT_COPY_BACK_WR_DATA, 4, 3, 0, '1, random_data());
    expect_err(ERR_UNKNOWN_DBID, 7'd4, '0);
    send_rxdat(flit, 1'b0);
    // Out of the entry range
    flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 5, ENTRIES + 3, 0, '1, random_data());
    expect_err(ERR_UNKNOWN_DBID, 7'd5, '0);
    send_rxdat(flit, 1'b0);
    // Unknown snoop data is the snoop engine's event, so none is logged here
    flit = make_flit(DAT_SNP_RESP_DATA, 5, ENTRIES + 3, 0, '1, random_data());
    send_rxdat(flit, 1'b0);
    // Memory data for an entry with no line
    flit = make_flit(DAT_COMP_DATA, int'(SNF_ID), 7, 1, '1, random_data());
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, '0);
    snf_dat_queue.push_back(flit);
    // Responses with nothing outstanding
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(2), PORT_RSP);
    snf_rsp_queue.push_back(snf_rsp(RSP_READ_RECEIPT, 2, 0, RESP_ERR_OK));
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(4), PORT_RSP);
    snf_rsp_queue.push_back(snf_rsp(RSP_COMP, 4, 0, RESP_ERR_OK));
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, '0, PORT_RSP);
    snf_rsp_queue.push_back(snf_rsp(RSP_DBID_RESP, 'hFFF, 3, RESP_ERR_OK));
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(1), PORT_RSP);
    snf_rsp_queue.push_back(snf_rsp(RSP_SNP_RESP, 1, 0, RESP_ERR_OK));
    // A line owned but no write outstanding, so the line is known
    alloc_line(9, 1'b0);
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(9), PORT_RSP);
    if (unknown_addr(9) == '0) fail("entry 9 holds a line but has no address");
    snf_rsp_queue.push_back(snf_rsp(RSP_COMP_DBID_RESP, 9, 3, RESP_ERR_OK));
    // Requester CompData is no buffer data and leaves the line alone
    flit = make_flit(DAT_COMP_DATA, 4, 9, 0, '1, random_data());
    send_rxdat(flit, 1'b0);
    // Both error sources in one burst
    for (int count = 0; count < 4; count++) begin
      flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 6, 12, 0, '1, random_data());
      expect_err(ERR_UNKNOWN_DBID, 7'd6, '0);
      send_rxdat(flit, 1'b0);
    end
    repeat (40) @(posedge clk);
    comp_data(9);
    free_line(9);
  endtask

  // Events of the write port and the response port in one cycle, and the
  // line address of each event. Flits and responses are queued in one cycle,
  // so every driver presents its item at the same clock edge.
  task automatic push_rx(input dat_flit_t flit);
    rx_queue.push_back('{flit: flit, owned: 1'b1});
    rx_pushed++;
  endtask

  function automatic dat_flit_t bad_check(input dat_flit_t flit, input int byte_idx);
    dat_flit_t bad = flit;
    bad.data_check[byte_idx] ^= 1'b1;
    return bad;
  endfunction

  task automatic case_err_events();
    int        req_idx = 2;
    int        mem_idx = 3;
    int        rsp_idx = 4;
    int        doubles;
    dat_flit_t flit;
    alloc_line(req_idx, 1'b0);
    alloc_line(mem_idx, 1'b0);
    alloc_line(rsp_idx, 1'b0);
    doubles = count_double;

    // Requester DataCheck alone: its entry's line
    flit = bad_check(make_flit(DAT_SNP_RESP_DATA, 3, req_idx, 0, '1, random_data()), 4);
    expect_err(ERR_REQ_DATA_CHECK, 7'd3, line_addr(req_idx));
    @(posedge clk);
    push_rx(flit);
    repeat (6) @(posedge clk);

    // Memory DataCheck alone: its entry's line
    rd_expect[mem_idx] = 1'b1;
    rd_seen[mem_idx] = 1'b0;
    rd_err[mem_idx] = RESP_ERR_OK;
    flit = bad_check(make_flit(DAT_COMP_DATA, int'(SNF_ID), mem_idx, 0, '1, random_data()), 17);
    expect_err(ERR_MEM_DATA_CHECK, SNF_ID, line_addr(mem_idx));
    @(posedge clk);
    snf_dat_queue.push_back(flit);
    repeat (6) @(posedge clk);

    // Requester DataCheck beside an unknown response of an entry with a line
    flit = bad_check(make_flit(DAT_SNP_RESP_DATA, 5, req_idx, 1, '1, random_data()), 30);
    expect_err(ERR_REQ_DATA_CHECK, 7'd5, line_addr(req_idx));
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(rsp_idx), PORT_RSP);
    @(posedge clk);
    push_rx(flit);
    snf_rsp_queue.push_back(snf_rsp(RSP_COMP, rsp_idx, 0, RESP_ERR_OK));
    repeat (6) @(posedge clk);

    // Memory DataCheck beside an unknown response of an entry with no line
    flit = bad_check(make_flit(DAT_COMP_DATA, int'(SNF_ID), mem_idx, 1, '1, random_data()), 0);
    expect_err(ERR_MEM_DATA_CHECK, SNF_ID, line_addr(mem_idx));
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(11), PORT_RSP);
    @(posedge clk);
    snf_dat_queue.push_back(flit);
    snf_rsp_queue.push_back(snf_rsp(RSP_READ_RECEIPT, 11, 0, RESP_ERR_OK));
    repeat (6) @(posedge clk);
    if (!rd_seen[mem_idx]) fail("memory read with DataCheck errors not completed");

    // Two unknown DBIDs, one on each port
    flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 6, 13, 0, '1, random_data());
    expect_err(ERR_UNKNOWN_DBID, 7'd6, '0);
    expect_err(ERR_UNKNOWN_DBID, SNF_ID, unknown_addr(req_idx), PORT_RSP);
    @(posedge clk);
    push_rx(flit);
    snf_rsp_queue.push_back(snf_rsp(RSP_DBID_RESP, req_idx, 5, RESP_ERR_OK));
    repeat (6) @(posedge clk);

    if (count_double - doubles != 3) begin
      fail($sformatf("%0d cycles with two events, expected 3", count_double - doubles));
    end
    comp_data(req_idx);
    comp_data(mem_idx);
    comp_data(rsp_idx);
    free_line(req_idx);
    free_line(mem_idx);
    free_line(rsp_idx);
  endtask

  // Requester and memory data meet in one cycle
  int ports_met;

  always @(posedge clk) begin
    if (rst_n && rxdat.valid && mem_rxdat.valid) ports_met++;
  end

  // The requester stream is kept busy from the moment memory data is due,
  // so the memory port must wait for a gap.
  task automatic case_both_ports();
    int mem_idx = 0;
    for (int idx = 0; idx < 5; idx++) alloc_line(idx, idx == 4);
    fork
      home_read(mem_idx, flow_line(mem_idx), 0);
      begin
        while (snf_dat_queue.size() == 0) @(posedge clk);
        for (int pair = 0; pair < 24; pair++) begin
          int idx = 1 + pair % 4;
          if (pair >= 4) while (!wd_seen[idx]) @(posedge clk);
          wd_expect[idx] = 1'b1;
          wd_seen[idx]   = 1'b0;
          for (int half = 0; half < 2; half++) begin
            dat_flit_t flit;
            flit = make_flit(DAT_NCB_WR_DATA_COMP_ACK, 1, idx, half, '1, random_data());
            wd_last[idx] = flit;
            wd_err[idx] = RESP_ERR_OK;
            send_rxdat(flit, 1'b1);
          end
        end
      end
    join
    for (int idx = 1; idx < 5; idx++) while (!wd_seen[idx]) @(posedge clk);
    if (ports_met == 0) fail("the two RXDAT ports never met");
    for (int idx = 0; idx < 5; idx++) begin
      comp_data(idx);
      free_line(idx);
    end
  endtask

  // Ordinary entries stop at the reserve, back-invalidations take it
  task automatic case_full_buffer();
    if (ENTRIES <= DATA_LINES) $fatal(1, "full needs more entries than data lines");
    for (int idx = 0; idx < DATA_LINES - RESERVED; idx++) alloc_line(idx, 1'b0);
    @(negedge clk);
    dat.la_valid    = 1'b1;
    dat.la_idx      = IDX_W'(DATA_LINES - RESERVED);
    dat.la_reserved = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (dat.la_ready) fail("ordinary allocation took a reserved line");
    end
    @(negedge clk);
    dat.la_valid = 1'b0;
    for (int idx = DATA_LINES - RESERVED; idx < DATA_LINES; idx++) alloc_line(idx, 1'b1);
    @(negedge clk);
    dat.la_valid    = 1'b1;
    dat.la_idx      = IDX_W'(DATA_LINES);
    dat.la_reserved = 1'b1;
    @(posedge clk);
    if (dat.la_ready) fail("allocation with no free line");
    @(negedge clk);
    dat.la_valid = 1'b0;

    // Every line written and read back, then released in a scrambled order
    for (int idx = 0; idx < DATA_LINES; idx++) begin
      send_write_data(idx, 0);
      comp_data(idx);
    end
    for (int step = 0; step < DATA_LINES; step++) free_line((step * 7) % DATA_LINES);
    for (int idx = 0; idx < 8; idx++) begin
      alloc_line(idx, 1'b0);
      send_write_data(idx, 0);
      comp_data(idx);
      free_line(idx);
    end
  endtask

  // CompData asked for in the cycle the last write data flit arrives
  int read_collisions;

  always @(posedge clk) begin
    if (rst_n && dut.u_read.cd_collides && !dut.u_read.cd_empty) read_collisions++;
  end

  task automatic case_early_read();
    for (int round = 0; round < 6; round++) begin
      int idx = round;
      int ticket;
      dat_flit_t flit;
      alloc_line(idx, 1'b0);
      wd_expect[idx] = 1'b1;
      wd_seen[idx] = 1'b0;
      flit = make_flit(DAT_COPY_BACK_WR_DATA, 1, idx, round % 2, '1, random_data());
      send_rxdat(flit, 1'b1);
      flit = make_flit(DAT_COPY_BACK_WR_DATA, 1, idx, 1 - round % 2, '1, random_data());
      wd_last[idx] = flit;
      wd_err[idx] = RESP_ERR_OK;
      ticket = rx_pushed++;
      rx_queue.push_back('{flit: flit, owned: 1'b1});
      while (rx_driven <= ticket) begin
        @(negedge clk);
        #1;
      end
      cd_seen[idx] = 1'b0;
      send_comp_data(idx, 7'd3, 12'(round), RESP_UC, RESP_ERR_OK, 4'd0, 1'b1);
      while (!cd_seen[idx]) @(posedge clk);
      while (!wd_seen[idx]) @(posedge clk);
      free_line(idx);
    end
    if (read_collisions == 0) fail("no read met a write of its half");
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  int flows_started;

  task automatic run_worker(input int idx, input int count, input int error_pct);
    while (flows_started < count) begin
      flows_started++;
      run_flow(idx, error_pct);
    end
  endtask

  task automatic run_random(input int count, input int workers, input int error_pct);
    flows_started = 0;
    for (int worker = 0; worker < workers; worker++) begin
      automatic int idx = worker;
      fork
        run_worker(idx, count, error_pct);
      join_none
    end
    wait fork;
  endtask

  // ===========================================================================
  // Second allocation port
  // ===========================================================================
  task automatic expect_free(input int count);
    @(negedge clk);
    if (lines_free != count) $fatal(1, "%0d lines free, the step needs %0d", lines_free, count);
  endtask

  // Full requester data with every granule poisoned
  task automatic write_poisoned(input int idx);
    wd_expect[idx] = 1'b1;
    wd_seen[idx]   = 1'b0;
    for (int half = 0; half < 2; half++) begin
      dat_flit_t flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 2, idx, half, '1, random_data());
      flit.poison  = 4'hF;
      wd_last[idx] = flit;
      wd_err[idx]  = RESP_ERR_OK;
      send_rxdat(flit, 1'b1);
    end
    while (!wd_seen[idx]) @(posedge clk);
  endtask

  // Leaves every line full and poisoned, so that a line which keeps the
  // byte-valid or poison bits of its last owner shows in its next CompData
  task automatic soil_lines();
    if (ENTRIES < DATA_LINES) $fatal(1, "soiling every line needs one entry per line");
    for (int idx = 0; idx < DATA_LINES; idx++) alloc_line(idx, idx >= DATA_LINES - RESERVED);
    for (int idx = 0; idx < DATA_LINES; idx++) begin
      write_poisoned(idx);
      if (model_poison[idx] != '1) fail("line not poisoned by its write data");
      comp_data(idx);
    end
    for (int idx = 0; idx < DATA_LINES; idx++) free_line(idx);
    expect_free(DATA_LINES);
  endtask

  // Both ports in one cycle, or the second alone, on soiled lines beside lines
  // held with known data. Each line is filled through its own TxnID and read
  // back with CompData.
  task automatic case_second();
    int held_first = DATA_LINES;
    int held_count = 6;
    soil_lines();
    for (int idx = held_first; idx < held_first + held_count; idx++) begin
      alloc_line(idx, 1'b0);
      send_write_data(idx, 0);
    end

    for (int round = 0; round < 18; round++) begin
      int kind = round % 3;
      int usual = (kind == 2) ? -1 : 2 * (round % 8);
      int second = 2 * (round % 8) + 1;
      bit read_now = (round / 3) % 2 == 1;
      bit taken;
      logic [LINE_ADDR_W-1:0] usual_line = flow_line(2 * (round % 8));
      logic [LINE_ADDR_W-1:0] second_line = flow_line(second);
      alloc_both(usual, kind == 1, second, read_now, second_line, 0, taken);
      if (!taken) fail($sformatf("round %0d: second line refused", round));
      fork
        if (usual >= 0) begin
          send_write_data(usual, 0);
          home_read(usual, usual_line, 0);
          comp_data(usual);
        end
        begin
          if (read_now) begin
            while (!rd_seen[second]) @(posedge clk);
          end else begin
            if (round % 2 == 1) send_snoop_data(second, 1'b1);
            home_read(second, second_line, 0);
          end
          comp_data(second);
        end
      join
      if (usual >= 0) free_line(usual);
      free_line(second);
    end

    for (int idx = held_first; idx < held_first + held_count; idx++) begin
      comp_data(idx);
      free_line(idx);
    end
    if (count_second_beside == 0 || count_early_reads == 0) fail("a second line case was missed");
  endtask

  // Offers the ports for up to three cycles and checks every ready against
  // the expected one. The offer ends with the first cycle that takes a line.
  task automatic offer_lines(input string step, input int usual, input bit reserved,
                             input int second, input bit want_usual, input bit want_second);
    bit done = 1'b0;
    la_lock.get();
    if (usual >= 0) entry_line[usual] = {$urandom(), $urandom()};
    if (second >= 0) entry_line[second] = {$urandom(), $urandom()};
    @(negedge clk);
    dat.la_valid        = usual >= 0;
    dat.la_idx          = IDX_W'((usual < 0) ? 0 : usual);
    dat.la_reserved     = reserved;
    dat.la_pair         = 1'b0;
    dat.la_second_valid = second >= 0;
    dat.la_second_idx   = IDX_W'((second < 0) ? 0 : second);
    for (int wait_cycle = 0; wait_cycle < 3 && !done; wait_cycle++) begin
      @(posedge clk);
      if (usual >= 0 && dat.la_ready !== want_usual) begin
        fail($sformatf("%s: la_ready %b, expected %b", step, dat.la_ready, want_usual));
      end
      if (second >= 0 && dat.la_second_ready !== want_second) begin
        fail($sformatf("%s: second ready %b, expected %b", step, dat.la_second_ready, want_second));
      end
      if (usual >= 0 && dat.la_ready) begin
        line_owned[usual]   = 1'b1;
        model_valid[usual]  = '0;
        model_poison[usual] = '0;
        done                = 1'b1;
      end
      if (second >= 0 && dat.la_second_ready) begin
        line_owned[second]   = 1'b1;
        model_valid[second]  = '0;
        model_poison[second] = '0;
        done                 = 1'b1;
      end
    end
    @(negedge clk);
    dat.la_valid        = 1'b0;
    dat.la_second_valid = 1'b0;
    la_lock.put();
  endtask

  // Second ready at 4 free lines and refused at 3 and below, whatever the
  // usual port does in the cycle
  task automatic case_second_edge();
    for (int idx = 0; idx < DATA_LINES - 4; idx++) alloc_line(idx, 1'b0);
    expect_free(4);
    offer_lines("4 free, ordinary and second", 28, 1'b0, 29, 1'b1, 1'b1);
    expect_free(2);
    offer_lines("2 free, ordinary and second", 30, 1'b0, 31, 1'b0, 1'b0);
    offer_lines("2 free, second alone", -1, 1'b0, 31, 1'b0, 1'b0);
    free_line(28);
    expect_free(3);
    offer_lines("3 free, second alone", -1, 1'b0, 28, 1'b0, 1'b0);
    offer_lines("3 free, ordinary and second", 28, 1'b0, 30, 1'b1, 1'b0);
    expect_free(2);
    free_line(28);
    expect_free(3);
    offer_lines("3 free, reserved and second", 32, 1'b1, 30, 1'b1, 1'b0);
    expect_free(2);
    free_line(32);
    free_line(29);
    expect_free(4);
    offer_lines("4 free, second alone", -1, 1'b0, 29, 1'b0, 1'b1);
    expect_free(3);
    offer_lines("3 free after a second, second alone", -1, 1'b0, 30, 1'b0, 1'b0);
    free_line(29);
    expect_free(4);
    offer_lines("4 free, reserved and second", 32, 1'b1, 29, 1'b1, 1'b1);
    expect_free(2);
    offer_lines("2 free, reserved and second", 33, 1'b1, 30, 1'b1, 1'b0);
    offer_lines("1 free, reserved and second", 34, 1'b1, 30, 1'b1, 1'b0);
    expect_free(0);
    offer_lines("no line free, second alone", -1, 1'b0, 30, 1'b0, 1'b0);

    // Every line written and read back through its own entry
    for (int idx = 0; idx < ENTRIES; idx++) begin
      if (line_owned[idx]) begin
        send_write_data(idx, 0);
        comp_data(idx);
      end
    end
    for (int idx = 0; idx < ENTRIES; idx++) if (line_owned[idx]) free_line(idx);
    expect_free(DATA_LINES);

    // A second line taken with more lines free, read on its own entry
    alloc_line(0, 1'b0);
    offer_lines("31 free, second alone", -1, 1'b0, 1, 1'b0, 1'b1);
    home_read(1, flow_line(1), 0);
    comp_data(1);
    free_line(1);
    free_line(0);
  endtask

  // One cycle of allocations and a release on the ports, each expected to be
  // taken. A negative entry leaves its port idle.
  task automatic step_lines(input string step, input int usual, input bit pair, input int second,
                            input int freed);
    @(negedge clk);
    dat.la_valid        = usual >= 0;
    dat.la_idx          = IDX_W'((usual < 0) ? 0 : usual);
    dat.la_reserved     = 1'b0;
    dat.la_pair         = pair;
    dat.la_second_valid = second >= 0;
    dat.la_second_idx   = IDX_W'((second < 0) ? 0 : second);
    dat.lf_valid        = freed >= 0;
    dat.lf_idx          = IDX_W'((freed < 0) ? 0 : freed);
    if (freed >= 0) line_owned[freed] = 1'b0;
    @(posedge clk);
    if (usual >= 0 && !dat.la_ready) fail($sformatf("%s: usual allocation refused", step));
    if (second >= 0 && !dat.la_second_ready) fail($sformatf("%s: second allocation refused", step));
    if (usual >= 0) line_owned[usual] = 1'b1;
    if (second >= 0) line_owned[second] = 1'b1;
  endtask

  task automatic idle_lines();
    @(negedge clk);
    dat.la_valid        = 1'b0;
    dat.la_pair         = 1'b0;
    dat.la_second_valid = 1'b0;
    dat.lf_valid        = 1'b0;
  endtask

  // lines_spare in the three cycles after the last step
  task automatic expect_spare(input string step, input bit [2:0] want);
    idle_lines();
    for (int after = 0; after < 3; after++) begin
      @(posedge clk);
      if (dat.lines_spare !== want[2-after]) begin
        fail($sformatf(
             "%s: lines_spare %b in cycle %0d, expected %b",
             step,
             dat.lines_spare,
             after + 1,
             want[2-after]
             ));
      end
    end
  endtask

  // lines_spare around 16 free lines, one cycle behind the count
  task automatic case_spare();
    int rises;
    int falls;
    la_lock.get();
    lf_lock.get();
    for (int idx = 0; idx < 15; idx++) step_lines("fill", idx, 1'b0, -1, -1);
    expect_spare("17 free", 3'b111);
    expect_free(17);
    rises = count_spare_rises;
    falls = count_spare_falls;

    step_lines("17 to 16", 15, 1'b0, -1, -1);
    expect_spare("17 to 16", 3'b111);
    step_lines("16 to 15", 16, 1'b0, -1, -1);
    expect_spare("16 to 15", 3'b100);
    step_lines("15 to 16", -1, 1'b0, -1, 16);
    expect_spare("15 to 16", 3'b011);

    // One cycle at 15 between two cycles at 16
    step_lines("16 to 15 for a cycle", 16, 1'b0, -1, -1);
    step_lines("15 back to 16", -1, 1'b0, -1, 16);
    expect_spare("one cycle at 15", 3'b011);

    // Allocation and release in one cycle keep 16
    step_lines("16 held through a swap", 16, 1'b0, -1, 15);
    expect_spare("16 held through a swap", 3'b111);
    step_lines("16 to 17", -1, 1'b0, -1, 16);
    expect_spare("16 to 17", 3'b111);

    // Two lines in one cycle, on both ports and as a pair
    step_lines("17 to 15 on both ports", 15, 1'b0, 16, -1);
    expect_spare("17 to 15 on both ports", 3'b100);
    step_lines("15 to 16", -1, 1'b0, -1, 15);
    step_lines("16 to 17", -1, 1'b0, -1, 16);
    expect_spare("15 to 17 over two cycles", 3'b111);
    step_lines("17 to 15 by a pair", 15, 1'b1, -1, -1);
    expect_spare("17 to 15 by a pair", 3'b100);
    step_lines("15 to 17 by a pair", -1, 1'b0, -1, 15);
    expect_spare("15 to 17 by a pair", 3'b011);
    expect_free(17);

    for (int idx = 0; idx < 15; idx++) step_lines("drain", -1, 1'b0, -1, idx);
    idle_lines();
    lf_lock.put();
    la_lock.put();
    if (count_spare_rises - rises < 4 || count_spare_falls - falls < 4) begin
      fail($sformatf(
           "lines_spare rose %0d and fell %0d times",
           count_spare_rises - rises,
           count_spare_falls - falls
           ));
    end
  endtask

  // Random traffic on both ports. The usual entry of a worker runs the flows
  // of the random test or an atomic on a line pair, and the second entry reads
  // through the home as the early read of a miss does.
  task automatic run_second_read(input int second, input logic [LINE_ADDR_W-1:0] line,
                                 input bit read_now, input int error_pct);
    if (read_now) begin
      while (!rd_seen[second]) @(posedge clk);
    end else begin
      if (chance(30)) send_snoop_data(second, 1'b1);
      home_read(second, line, error_pct);
    end
    comp_data(second);
    if (chance(30)) memory_write(second, line, error_pct);
    free_line(second);
  endtask

  // The two entries of a worker take turns. Under Verilator a fork inside a
  // task that several workers run at once sees the arguments of the last
  // caller in every branch.
  task automatic run_dual(input int usual, input int second, input int error_pct);
    bit with_usual = chance(70);
    bit read_now = chance(50);
    bit usual_first = chance(50);
    bit taken;
    logic [LINE_ADDR_W-1:0] line = flow_line(second);
    alloc_both(with_usual ? usual : -1, chance(20), second, read_now, line, error_pct, taken);
    if (with_usual && usual_first) run_flow(usual, error_pct, 1'b1);
    if (!taken) begin
      alloc_line(second, 1'b0);
      read_now = 1'b0;
    end
    run_second_read(second, line, read_now, error_pct);
    if (with_usual && !usual_first) run_flow(usual, error_pct, 1'b1);
  endtask

  // Workers pause between flows in alternate phases, so that the free count
  // swings between a full buffer and more than half of it free
  int dual_gap;

  task automatic run_dual_worker(input int usual, input int second, input int count,
                                 input int error_pct);
    while (flows_started < count) begin
      int kind;
      repeat (urand(0, dual_gap)) @(posedge clk);
      flows_started++;
      kind = urand(0, 7);
      case (kind)
        0: run_flow(usual, error_pct);
        1: run_atomic(usual);
        default: run_dual(usual, second, error_pct);
      endcase
    end
  endtask

  task automatic case_second_random(input int count, input int error_pct);
    flows_started = 0;
    dual_gap = 0;
    fork
      while (flows_started < count) begin
        repeat (400) @(posedge clk);
        dual_gap = (dual_gap == 0) ? 150 : 0;
      end
    join_none
    for (int worker = 0; worker < ENTRIES / 2; worker++) begin
      automatic int usual = 2 * worker;
      fork
        run_dual_worker(usual, usual + 1, count, error_pct);
      join_none
    end
    wait fork;
    $display("second lines %0d taken (%0d beside the usual port, %0d with their read), %0d refused",
             count_second_taken, count_second_beside, count_early_reads, count_second_refused);
    $display("pairs %0d, lines_spare rose %0d and fell %0d times", count_pairs, count_spare_rises,
             count_spare_falls);
    if (count_second_taken == 0 || count_second_beside == 0 || count_early_reads == 0
        || count_pairs == 0 || count_spare_falls == 0) begin
      fail("random traffic missed a kind of allocation or the spare flag edge");
    end
    if (ENTRIES > DATA_LINES && count_second_refused == 0) begin
      fail("random traffic never ran the buffer down to the second port limit");
    end
  endtask

  // ===========================================================================
  // Line full reports
  // ===========================================================================
  int full_cycle[ENTRIES];
  int wd_cycle  [ENTRIES];

  always @(posedge clk) begin
    if (rst_n && dat.full_valid) begin
      if (!line_owned[dat.full_idx] || model_valid[dat.full_idx] != '1) begin
        fail($sformatf("line full reported for entry %0d", dat.full_idx));
      end
      full_cycle[dat.full_idx] = cycle;
    end
    if (rst_n && dat.wd_valid) wd_cycle[dat.wd_idx] = cycle;
  end

  // Requester bytes and snooped bytes in either order. A line that the last
  // requester flit completes is reported no later than the write data event.
  task automatic case_line_full();
    logic [LINE_BYTES-1:0] req_be[5] = '{
        '1,
        {32'h0, 32'hFFFF_FFFF},
        {32'h0, 32'hFFFF_FFFF},
        {32'h0, 32'hFFFF_0FFF},
        {32'h0000_FFFF, 32'h0}
    };
    logic [LINE_BYTES-1:0] snp_be[5] = '{
        '0,
        {32'hFFFF_FFFF, 32'h0},
        {32'hFFFF_FFFF, 32'h0},
        {32'hFFFF_FFFF, 32'h0000_7000},
        '1
    };
    bit snp_first[5] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
    bit covers[5] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1};
    for (int idx = 0; idx < 5; idx++) begin
      bit req_last = snp_first[idx] || snp_be[idx] == '0;
      alloc_line(idx, 1'b0);
      full_cycle[idx] = -1;
      wd_expect[idx]  = 1'b1;
      wd_seen[idx]    = 1'b0;
      wd_err[idx]     = RESP_ERR_OK;
      for (int pass = 0; pass < 2; pass++) begin
        bit snoop_pass = (pass == 0) == snp_first[idx];
        for (int half = 0; half < 2; half++) begin
          logic [BE_W-1:0] be;
          dat_flit_t flit;
          if (snoop_pass) begin
            be = snp_be[idx][half*BE_W+:BE_W];
            if (snp_be[idx] == '0) continue;
            flit = make_flit(
                (snp_be[idx] == '1) ? DAT_SNP_RESP_DATA : DAT_SNP_RESP_DATA_PTL,
                5,
                idx,
                half,
                be,
                random_data()
            );
            flit.resp = RESP_I_PD;
          end else begin
            be = req_be[idx][half*BE_W+:BE_W];
            flit = make_flit(DAT_NON_COPY_BACK_WR_DATA, 2, idx, half, be, random_data());
            wd_last[idx] = flit;
          end
          send_rxdat(flit, 1'b1);
        end
      end
      while (!wd_seen[idx]) @(posedge clk);
      repeat (4) @(posedge clk);
      if (covers[idx] && full_cycle[idx] < 0) begin
        fail($sformatf("case %0d: full line not reported", idx));
      end else if (!covers[idx] && full_cycle[idx] >= 0) begin
        fail($sformatf("case %0d: partial line reported full", idx));
      end else if (covers[idx] && req_last && full_cycle[idx] > wd_cycle[idx]) begin
        fail($sformatf("case %0d: line full reported after the write data event", idx));
      end
      comp_data(idx);
      free_line(idx);
    end
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  task automatic clear_testbench();
    cd_queue.delete();
    cd_half = 0;
    snf_rsp_queue.delete();
    snf_dat_queue.delete();
    snf_writes.delete();
    err_expected.delete();
    for (int idx = 0; idx < ENTRIES; idx++) begin
      wd_expect[idx]      = 1'b0;
      rd_expect[idx]      = 1'b0;
      receipt_expect[idx] = 1'b0;
      comp_expect[idx]    = 1'b0;
      cd_expect[idx]      = 1'b0;
    end
    dat.la_valid        = 1'b0;
    dat.la_second_valid = 1'b0;
    dat.lf_valid        = 1'b0;
    dat.cd_valid        = 1'b0;
    mem.req_valid       = 1'b0;
    rxdat.valid         = 1'b0;
    rx_queue.delete();
    rx_pushed = 0;
    rx_driven = 0;
    epoch++;
    la_lock  = new(1);
    lf_lock  = new(1);
    cd_lock  = new(1);
    req_lock = new(1);
  endtask

  task automatic case_reset();
    fork
      run_random(1000000, 8, 5);
    join_none
    repeat (urand(300, 600)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    disable fork;
    clear_testbench();
    repeat (4) @(posedge clk);
    if (mem_txreq.valid || txdat.valid || mem_txdat.valid || err.valid) begin
      fail("outputs active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    // First cycle out of reset
    dat.la_valid = 1'b1;
    dat.la_idx = IDX_W'(4);
    dat.la_reserved = 1'b0;
    mem.req_valid = 1'b1;
    mem.req_kind = MEM_READ_DMT;
    mem.req_idx = IDX_W'(5);
    mem.req_line = flow_line(5);
    mem.req_qos = 4'd3;
    mem.req_receipt = 1'b1;
    mem.req_return_nid = 7'd2;
    mem.req_return_txn_id = 12'h0AB;
    mem.req_resp = RESP_SC;
    mem.req_resp_err = RESP_ERR_OK;
    issued_req[5] = '{
        kind: MEM_READ_DMT,
        line: mem.req_line,
        qos: 4'd3,
        return_nid: 7'd2,
        return_txn_id: 12'h0AB,
        resp: RESP_SC,
        resp_err: RESP_ERR_OK,
        receipt: 1'b1
    };
    receipt_expect[5] = 1'b1;
    receipt_seen[5] = 1'b0;
    @(posedge clk);
    if (!dat.la_ready || !mem.req_ready || !mem_txreq.valid) begin
      fail("no acceptance in the first cycle after reset");
    end
    model_valid[4]  = '0;
    model_poison[4] = '0;
    @(negedge clk);
    dat.la_valid  = 1'b0;
    mem.req_valid = 1'b0;
    while (!receipt_seen[5]) @(posedge clk);
    send_write_data(4, 0);
    comp_data(4);
    free_line(4);
    run_random(60, 6, 5);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    cd_half = 0;
    epoch   = 0;
    clear_testbench();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "reads":         case_reads();
      "writes":        case_writes();
      "merge":         case_merge();
      "merge_nderr":   case_merge_nderr();
      "wdata_held":    case_wdata_held();
      "errors":        case_errors();
      "unknown":       case_unknown();
      "err_events":    case_err_events();
      "both_ports":    case_both_ports();
      "early_read":    case_early_read();
      "full":          case_full_buffer();
      "reset":         case_reset();
      "atomic":        case_atomic();
      "line_full":     case_line_full();
      "random":        run_random(flows, 12, 5);
      "second":        case_second();
      "second_edge":   case_second_edge();
      "spare":         case_spare();
      "second_random": case_second_random(flows, 5);
      default:         $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (50) @(posedge clk);
    foreach (err_expected[i]) begin
      fail($sformatf(
           "%s error from %0d address %0h not logged",
           err_expected[i].kind.name(),
           err_expected[i].src,
           err_expected[i].addr
           ));
    end
    if (cd_queue.size() != 0) fail("CompData still expected");
    if (snf_writes.size() != 0) fail("memory write data still expected");
    if (dut.u_alloc.free_count != DATA_LINES) fail("data lines leaked");
    if (lines_free != DATA_LINES) fail($sformatf("%0d lines free in the model", lines_free));
    $display("%s: %0d CompData flits, %0d write flits, %0d events, %0d errors logged, %0d cycles",
             test_name, count_cd_flits, count_wr_flits, count_events, count_errs, cycle);
    foreach (count_held[port]) $display("  %s held off %0d cycles", port, count_held[port]);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
