// =============================================================================
// bh_dvm_test_lines.svh : DVM node scenarios for line coverage
// =============================================================================
// Included in the body of bh_dvm_test.

task automatic run_line_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "lines_link_drop":    lines_link_drop();
    "lines_log_saturate": lines_log_saturate();
    default:              found = 1'b0;
  endcase
endtask

// =============================================================================
// Flits dropped for want of a credit
// =============================================================================
// Each round resets the node and drives the chosen RX channels in the first
// cycle after reset, when no credit is outstanding. The RSP and DAT flits are
// LCrdReturn, which the scoreboard takes as no message, so the only event of
// each is the link error that the test expects here.
task automatic lines_link_drop();
  bit drop_req  [4] = '{0, 0, 0, 1};
  bit drop_rsp  [4] = '{1, 0, 1, 1};
  bit drop_dat  [4] = '{0, 1, 1, 1};
  int req_source[4] = '{0, 0, 0, 4};
  int rsp_source[4] = '{5, 0, 7, 9};
  int dat_source[4] = '{0, 6, 8, 10};

  bring_up();
  traffic(10, "traffic before the first reset");
  check_log();

  foreach (drop_rsp[round]) begin
    req_flit_t request;
    rsp_flit_t answer;
    dat_flit_t data;
    reset_now();

    // Events of one cycle go in RXREQ, RXRSP, RXDAT order
    if (drop_req[round]) begin
      request        = '0;
      request.tgt_id = cfg.home_id[NODEID_W-1:0];
      request.src_id = NODEID_W'(req_source[round]);
      request.txn_id = TXNID_W'(11 + round);
      request.opcode = REQ_DVM_OP;
      request.size   = DVM_SIZE;
      request.addr   = part_t'(DVM_VICI) | part_t'('h7700 + round);
      env.mesh.rxreq.vif.flitv <= 1'b1;
      env.mesh.rxreq.vif.flit  <= request;
      env.sb.req_drop_expected++;
      env.ref_model.expect_event(ERR_LINK_PROTOCOL, req_source[round], request.addr);
    end
    if (drop_rsp[round]) begin
      answer        = '0;
      answer.tgt_id = cfg.home_id[NODEID_W-1:0];
      answer.src_id = NODEID_W'(rsp_source[round]);
      answer.opcode = RSP_LCRD_RETURN;
      env.mesh.rxrsp.vif.flitv <= 1'b1;
      env.mesh.rxrsp.vif.flit  <= answer;
      env.ref_model.expect_event(ERR_LINK_PROTOCOL, rsp_source[round]);
    end
    if (drop_dat[round]) begin
      data        = '0;
      data.tgt_id = cfg.home_id[NODEID_W-1:0];
      data.src_id = NODEID_W'(dat_source[round]);
      data.opcode = DAT_LCRD_RETURN;
      env.mesh.rxdat.vif.flitv <= 1'b1;
      env.mesh.rxdat.vif.flit  <= data;
      env.ref_model.expect_event(ERR_LINK_PROTOCOL, dat_source[round]);
    end

    check_log();
    wait_links();
  end

  // The node works normally after the last round
  bring_up();
  traffic(10, "traffic after the dropped flits");
  final_syncs();
  check_log();
endtask

// =============================================================================
// ERR_COUNT saturation under errors on three channels at once
// =============================================================================
// A lone stray PCrdReturn is logged first. Then each round sends a stray
// PCrdReturn, a stray SnpResp and a payload for no entry, as fast as the link
// credits allow, so that events of three units meet in one cycle, until more
// than 0xFFFF events are counted. The flits go in batches that let the mesh
// drain in between, because the environment stops a run that goes
// STALL_LIMIT cycles without a Comp while work is open.
localparam int SATURATE_BATCHES = 11;
localparam int SATURATE_ROUNDS = 2000;
localparam int SATURATE_SOURCES = 6;

task automatic lines_log_saturate();
  bring_up();
  traffic(5, "traffic before the error storm");
  final_syncs();
  check_log();

  env.mesh.rxreq.push(stray_credit_return(3, 12'h3A5));
  wait_quiet("the first stray PCrdReturn");

  for (int batch = 0; batch < SATURATE_BATCHES; batch++) begin
    for (int round = 0; round < SATURATE_ROUNDS; round++) begin
      int source;
      source = (batch * SATURATE_ROUNDS + round) % SATURATE_SOURCES;
      env.mesh.rxreq.push(stray_credit_return(source, 12'(round)));
      env.mesh.rxrsp.push(stray_answer(source, round % (cfg.entries + 1)));
      env.mesh.rxdat.push(stray_payload(source, round % cfg.entries));
      env.sb.stray_expected++;
      env.sb.unknown_payload_expected++;
    end
    wait_quiet($sformatf("error storm, batch %0d", batch));
  end

  check_saturated_log();

  // Normal traffic after the storm, with a fresh log
  traffic(10, "traffic after the error storm");
  final_syncs();
  check_counters();
  check_log();
endtask

function automatic req_flit_t stray_credit_return(int source, logic [11:0] tag);
  req_flit_t flit;
  flit           = '0;
  flit.tgt_id    = cfg.home_id[NODEID_W-1:0];
  flit.src_id    = NODEID_W'(source);
  flit.txn_id    = TXNID_W'(tag);
  flit.opcode    = REQ_PCRD_RETURN;
  flit.pcrd_type = DVM_PCRD_TYPE;
  flit.addr      = part_t'({tag, 4'h5});
  return flit;
endfunction

function automatic rsp_flit_t stray_answer(int source, int snoop_context);
  rsp_flit_t flit;
  flit        = '0;
  flit.tgt_id = cfg.home_id[NODEID_W-1:0];
  flit.src_id = NODEID_W'(source);
  flit.txn_id = TXNID_W'(snoop_context);
  flit.opcode = RSP_SNP_RESP;
  return flit;
endfunction

function automatic dat_flit_t stray_payload(int source, int entry);
  dat_flit_t flit;
  flit            = '0;
  flit.tgt_id     = cfg.home_id[NODEID_W-1:0];
  flit.src_id     = NODEID_W'(source);
  flit.txn_id     = TXNID_W'(entry);
  flit.opcode     = DAT_NON_COPY_BACK_WR_DATA;
  flit.be         = BE_W'(8'hFF);
  flit.data       = DATA_W'(52'h5A5A);
  flit.data_check = data_check_gen(flit.data);
  return flit;
endfunction

// The log of a run with more events than ERR_COUNT holds, then cleared
task automatic check_saturated_log();
  logic  [APB_DATA_W-1:0] info;
  logic  [APB_DATA_W-1:0] count;
  logic  [APB_DATA_W-1:0] irq_status;
  logic  [APB_DATA_W-1:0] addr_lo;
  logic  [APB_DATA_W-1:0] addr_hi;
  part_t                  logged_addr;
  logic  [          15:0] types;
  int                     events;
  cycles(16);
  events = env.ref_model.event_type.size();
  types  = '0;
  foreach (env.ref_model.event_type[k]) types[env.ref_model.event_type[k]] = 1'b1;
  tb_info($sformatf("error storm: %0d events expected", events));
  if (events <= 32'hFFFF) tb_error($sformatf("only %0d events, too few to saturate", events));

  env.apb.read(DVM_REG_ERR_COUNT, count);
  env.apb.read(DVM_REG_ERR_INFO, info);
  env.apb.read(DVM_REG_IRQ_STATUS, irq_status);
  env.apb.read(DVM_REG_ERR_ADDR_LO, addr_lo);
  env.apb.read(DVM_REG_ERR_ADDR_HI, addr_hi);
  logged_addr = {addr_hi[19:0], addr_lo};
  if (count !== 32'h0000_FFFF)
    tb_error($sformatf("ERR_COUNT reads %h after %0d events, expected 0000ffff", count, events));
  if (irq_status[15:0] !== types)
    tb_error($sformatf("IRQ_STATUS reads %h, expected %h", irq_status[15:0], types));
  if (info[1:0] !== 2'b11) tb_error($sformatf("ERR_INFO VALID and OVERFLOW read %b", info[1:0]));
  if (int'(info[7:4]) != env.ref_model.event_type[0])
    tb_error($sformatf(
             "ERR_INFO.TYPE reads %0d, expected %0d", info[7:4], env.ref_model.event_type[0]));
  if (int'(info[14:8]) != env.ref_model.event_src[0])
    tb_error($sformatf(
             "ERR_INFO.SOURCE reads %0d, expected %0d", info[14:8], env.ref_model.event_src[0]));
  if (logged_addr !== env.ref_model.event_addr[0])
    tb_error($sformatf("ERR_ADDR reads %h, expected %h", logged_addr, env.ref_model.event_addr[0]));

  env.apb.write(DVM_REG_ERR_CLEAR, 32'h1);
  env.apb.write(DVM_REG_IRQ_STATUS, 32'hFFFF);
  env.ref_model.event_type.delete();
  env.ref_model.event_src.delete();
  env.ref_model.event_addr.delete();
  env.ref_model.event_cycle.delete();
  env.apb.expect_read(DVM_REG_ERR_COUNT, 32'hFFFF, 32'h0, "ERR_COUNT after clear");
  env.apb.expect_read(DVM_REG_ERR_INFO, 32'h3, 32'h0, "ERR_INFO after clear");
endtask
