-- =============================================================================
-- hnf_protocol.m : HN-F coherence protocol, message level
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NUM_RNF   : 3;
  NUM_LINE  : 2;
  CHAIN_MAX : 7;
  MAX_OUTSTANDING : 2;

-- =============================================================================
-- Types
-- =============================================================================

type
  rnf_t  : scalarset(NUM_RNF);
  line_t : scalarset(NUM_LINE);
  inst_t : 0..1;
  pos_t  : 0..CHAIN_MAX - 1;

  cstate_t : enum { CS_I, CS_SC, CS_SD, CS_UC, CS_UD, CS_UCE };

  op_t : enum {
    OP_NONE,
    OP_READ_SHARED,
    OP_READ_UNIQUE,
    OP_CLEAN_UNIQUE,
    OP_MAKE_UNIQUE,
    OP_EVICT,
    OP_WRITE_BACK_FULL,
    OP_WRITE_CLEAN_FULL,
    OP_WRITE_EVICT_FULL
  };

  snp_t : enum {
    SNP_SHARED_FWD,
    SNP_UNIQUE_FWD,
    SNP_UNIQUE,
    SNP_CLEAN_INVALID,
    SNP_MAKE_INVALID
  };

  -- Each channel class holds one message per RN-F and line, which the
  -- protocol never exceeds, so the channels need no slot order. Requests,
  -- CompAck and CopyBack data reach the home in the step that sends them.
  chan_t : enum { CH_SNP, CH_SNP_RESP, CH_DAT, CH_RSP };

  -- Every message carries its line. rnf is the RN-F at the far end from the
  -- home, and req with inst names the tracker entry (DBID) unless bi is set.
  -- An RN-F can send a new request to a line once its CompAck or write data
  -- is sent, so the home holds up to two entries per RN-F and line.
  mtype_t : enum {
    M_REQ,
    M_COMP_ACK,
    M_SNP_RESP,
    M_SNP_RESP_DATA,
    M_SNP_RESP_FWDED,
    M_CB_WR_DATA,
    M_SNP,
    M_COMP,
    M_COMP_DBID_RESP,
    M_COMP_DATA,
    M_WRITE_NO_SNP
  };

  msg_t : record
    mtype : mtype_t;
    line  : line_t;
    rnf   : rnf_t;
    bi    : boolean;
    req   : rnf_t;
    inst  : inst_t;
    op    : op_t;
    snp   : snp_t;
    resp  : cstate_t;
    fwd   : cstate_t;
    pd    : boolean;
    fresh : boolean;
  end;

  phase_t : enum {
    PH_IDLE,
    PH_CHAIN,
    PH_READY,
    PH_WAIT_WAY,
    PH_WAIT_BI,
    PH_ACTIVE
  };

  entry_t : record
    phase    : phase_t;
    op       : op_t;
    pos      : pos_t;
    snp      : snp_t;
    snp_pend : array [rnf_t] of boolean;
    ack_pend : boolean;
    mem_pend : boolean;
    dat_pend : boolean;
    listed   : boolean;
    has_data : boolean;
    fresh    : boolean;
    early    : boolean;
    was_dirty: boolean;
    wait_rank: 0..NUM_LINE - 1;
  end;

  bi_entry_t : record
    active   : boolean;
    victim   : line_t;
    for_line : line_t;
    for_req  : rnf_t;
    for_inst : inst_t;
    snp_pend : array [rnf_t] of boolean;
    mem_pend : boolean;
  end;

  sf_entry_t : record
    valid       : boolean;
    tag         : line_t;
    pres        : array [rnf_t] of boolean;
    owner_valid : boolean;
    owner       : rnf_t;
    dirty       : boolean;
    pin_valid   : boolean;
    pin_bi      : boolean;
    pin_req     : rnf_t;
    pin_line    : line_t;
    pin_inst    : inst_t;
  end;

  cache_t : record
    st    : cstate_t;
    fresh : boolean;
    req   : op_t;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  cache     : array [rnf_t] of array [line_t] of cache_t;
  ent       : array [rnf_t] of array [line_t] of array [inst_t] of entry_t;
  bi        : bi_entry_t;
  sf        : sf_entry_t;
  mem_fresh : array [line_t] of boolean;
  ch        : array [chan_t] of array [rnf_t] of array [line_t] of msg_t;
  mem_req   : array [line_t] of msg_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function has_data(st : cstate_t) : boolean;
begin
  return st = CS_SC | st = CS_SD | st = CS_UC | st = CS_UD;
end;

function is_unique(st : cstate_t) : boolean;
begin
  return st = CS_UC | st = CS_UD | st = CS_UCE;
end;

function outstanding() : 0..NUM_RNF * NUM_LINE;
var n : 0..NUM_RNF * NUM_LINE;
begin
  n := 0;
  for r : rnf_t do
    for l : line_t do
      if cache[r][l].req != OP_NONE then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function active(r : rnf_t; l : line_t; k : inst_t) : boolean;
begin
  return ent[r][l][k].phase != PH_IDLE;
end;

procedure send(m : msg_t);
var c : chan_t;
begin
  switch m.mtype
  case M_WRITE_NO_SNP:
    assert isundefined(mem_req[m.line].mtype) "memory request channel overflow";
    mem_req[m.line] := m;
  else
    switch m.mtype
    case M_SNP:
      c := CH_SNP;
    case M_SNP_RESP, M_SNP_RESP_DATA, M_SNP_RESP_FWDED:
      c := CH_SNP_RESP;
    case M_COMP_DATA:
      c := CH_DAT;
    case M_COMP, M_COMP_DBID_RESP:
      c := CH_RSP;
    else
      error "message class without a channel";
    endswitch;
    assert isundefined(ch[c][m.rnf][m.line].mtype) "channel overflow";
    ch[c][m.rnf][m.line] := m;
  endswitch;
end;

procedure send_snoop(o : rnf_t; l : line_t; kind : snp_t;
                     is_bi : boolean; q : rnf_t; k : inst_t);
var m : msg_t;
begin
  undefine m;
  m.mtype := M_SNP;
  m.line  := l;
  m.rnf   := o;
  m.snp   := kind;
  m.bi    := is_bi;
  if !is_bi then
    m.req  := q;
    m.inst := k;
  endif;
  send(m);
end;

procedure send_to_rnf(kind : mtype_t; r : rnf_t; l : line_t; k : inst_t;
                      resp : cstate_t);
var m : msg_t;
begin
  undefine m;
  m.mtype := kind;
  m.line  := l;
  m.rnf   := r;
  m.inst  := k;
  if kind = M_COMP then
    m.resp := resp;
  endif;
  send(m);
end;

-- The SN-F is ordered per line and the home never reads a line with a write
-- in flight, so a memory read, DMT or home-bound, samples memory when it is
-- issued. A read issued too early returns stale data and fails the data check.
procedure send_read_no_snp(r : rnf_t; l : line_t; k : inst_t; grant : cstate_t);
var m : msg_t;
begin
  undefine m;
  m.mtype := M_COMP_DATA;
  m.line  := l;
  m.rnf   := r;
  m.inst  := k;
  m.resp  := grant;
  m.pd    := false;
  m.fresh := mem_fresh[l];
  send(m);
end;

-- Memory data of a read
procedure read_memory(r : rnf_t; l : line_t; k : inst_t; grant : cstate_t);
var m : msg_t;
begin
  alias e : ent[r][l][k] do
  if e.early then
    undefine m;
    m.mtype := M_COMP_DATA;
    m.line  := l;
    m.rnf   := r;
    m.inst  := k;
    m.resp  := grant;
    m.pd    := false;
    m.fresh := e.fresh;
    send(m);
    e.early := false;
    undefine e.fresh;
  else
    send_read_no_snp(r, l, k, grant);
  endif;
  endalias;
end;

procedure send_write_no_snp(l : line_t; is_bi : boolean; q : rnf_t; k : inst_t;
                            fresh : boolean);
var m : msg_t;
begin
  undefine m;
  m.mtype := M_WRITE_NO_SNP;
  m.line  := l;
  m.bi    := is_bi;
  if !is_bi then
    m.req  := q;
    m.inst := k;
  endif;
  m.fresh := fresh;
  send(m);
end;

-- A store makes every other copy of the line stale, wherever it sits.
procedure make_others_stale(r : rnf_t; l : line_t);
begin
  for o : rnf_t do
    if o != r & has_data(cache[o][l].st) then
      cache[o][l].fresh := false;
    endif;
  endfor;
  mem_fresh[l] := false;
  for c : chan_t do
    for o : rnf_t do
      if !isundefined(ch[c][o][l].mtype) & !isundefined(ch[c][o][l].fresh) then
        ch[c][o][l].fresh := false;
      endif;
    endfor;
  endfor;
  if !isundefined(mem_req[l].mtype) & !isundefined(mem_req[l].fresh) then
    mem_req[l].fresh := false;
  endif;
  for q : rnf_t do
    for k : inst_t do
      if active(q, l, k) & !isundefined(ent[q][l][k].fresh) then
        ent[q][l][k].fresh := false;
      endif;
    endfor;
  endfor;
end;

-- =============================================================================
-- Filter
-- =============================================================================

function others_present(r : rnf_t) : boolean;
begin
  return exists o : rnf_t do o != r & sf.pres[o] endexists;
end;

function owner_other(r : rnf_t) : boolean;
begin
  return sf.owner_valid & sf.owner != r;
end;

function only_owner_other(r : rnf_t) : boolean;
begin
  return owner_other(r) &
         forall o : rnf_t do (o = r | o = sf.owner) | !sf.pres[o] endforall;
end;

procedure sf_set_owner(r : rnf_t; dirty : boolean);
begin
  sf.owner_valid := true;
  sf.owner       := r;
  sf.dirty       := dirty;
end;

procedure sf_clear_owner();
begin
  sf.owner_valid := false;
  undefine sf.owner;
  sf.dirty := false;
end;

procedure sf_remove(o : rnf_t);
begin
  sf.pres[o] := false;
  if sf.owner_valid & sf.owner = o then
    sf_clear_owner();
  endif;
end;

procedure sf_write_empty(l : line_t);
begin
  sf.valid := true;
  sf.tag   := l;
  for o : rnf_t do
    sf.pres[o] := false;
  endfor;
  sf_clear_owner();
end;

procedure sf_invalidate();
begin
  sf.valid := false;
  undefine sf.tag;
  for o : rnf_t do
    sf.pres[o] := false;
  endfor;
  sf_clear_owner();
end;

function pinned_by(r : rnf_t; l : line_t; k : inst_t) : boolean;
begin
  return sf.pin_valid & !sf.pin_bi & sf.pin_req = r & sf.pin_line = l &
         sf.pin_inst = k;
end;

procedure pin_request(r : rnf_t; l : line_t; k : inst_t);
begin
  sf.pin_valid := true;
  sf.pin_bi    := false;
  sf.pin_req   := r;
  sf.pin_line  := l;
  sf.pin_inst  := k;
end;

procedure pin_bi();
begin
  sf.pin_valid := true;
  sf.pin_bi    := true;
  undefine sf.pin_req;
  undefine sf.pin_line;
  undefine sf.pin_inst;
end;

-- =============================================================================
-- Home decisions
-- =============================================================================

procedure snoop_others(r : rnf_t; l : line_t; k : inst_t; kind : snp_t);
begin
  ent[r][l][k].snp := kind;
  for o : rnf_t do
    if o != r & sf.pres[o] then
      ent[r][l][k].snp_pend[o] := true;
      send_snoop(o, l, kind, false, r, k);
    endif;
  endfor;
end;

procedure grant_clean_unique(r : rnf_t; l : line_t; k : inst_t);
begin
  sf_set_owner(r, ent[r][l][k].was_dirty);
  send_to_rnf(M_COMP, r, l, k, CS_UC);
end;

-- Lookup result for a request that heads its chain and, when it allocates,
-- holds the way.
procedure decide(r : rnf_t; l : line_t; k : inst_t);
var hit : boolean;
begin
  alias e : ent[r][l][k] do
  hit := sf.valid & sf.tag = l;
  e.phase := PH_ACTIVE;
  for o : rnf_t do
    e.snp_pend[o] := false;
  endfor;
  e.ack_pend := false;
  e.mem_pend := false;
  e.dat_pend := false;

  switch e.op

  case OP_READ_SHARED:
    sf.pres[r] := true;
    e.ack_pend := true;
    if !others_present(r) then
      sf_set_owner(r, false);
      read_memory(r, l, k, CS_UC);
    elsif owner_other(r) then
      e.snp := SNP_SHARED_FWD;
      e.snp_pend[sf.owner] := true;
      send_snoop(sf.owner, l, SNP_SHARED_FWD, false, r, k);
    else
      -- An owner hint naming the requester is stale, because R asks.
      if sf.owner_valid then
        sf_clear_owner();
      endif;
      send_read_no_snp(r, l, k, CS_SC);
    endif;

  case OP_READ_UNIQUE:
    sf.pres[r] := true;
    e.ack_pend := true;
    if !others_present(r) then
      sf_set_owner(r, false);
      read_memory(r, l, k, CS_UC);
    elsif only_owner_other(r) then
      e.snp := SNP_UNIQUE_FWD;
      e.snp_pend[sf.owner] := true;
      send_snoop(sf.owner, l, SNP_UNIQUE_FWD, false, r, k);
    else
      e.has_data := false;
      snoop_others(r, l, k, SNP_UNIQUE);
    endif;

  case OP_CLEAN_UNIQUE:
    e.was_dirty := sf.owner_valid & sf.owner = r & sf.dirty;
    sf.pres[r] := true;
    e.ack_pend := true;
    e.has_data := false;
    if others_present(r) then
      snoop_others(r, l, k, SNP_CLEAN_INVALID);
    else
      grant_clean_unique(r, l, k);
    endif;

  case OP_MAKE_UNIQUE:
    sf.pres[r] := true;
    e.ack_pend := true;
    if others_present(r) then
      snoop_others(r, l, k, SNP_MAKE_INVALID);
    else
      sf_set_owner(r, true);
      send_to_rnf(M_COMP, r, l, k, CS_UC);
    endif;

  case OP_EVICT:
    if hit & sf.pres[r] then
      sf_remove(r);
    endif;
    send_to_rnf(M_COMP, r, l, k, CS_I);

  case OP_WRITE_BACK_FULL, OP_WRITE_CLEAN_FULL, OP_WRITE_EVICT_FULL:
    e.listed := hit & sf.pres[r];
    e.dat_pend := true;
    send_to_rnf(M_COMP_DBID_RESP, r, l, k, CS_I);

  else
    error "decide: bad opcode";
  endswitch;
  endalias;
end;

-- Set waiters are served in the order in which they started to wait.
procedure wait_on_set(r : rnf_t; l : line_t; k : inst_t);
var n : 0..NUM_LINE;
begin
  n := 0;
  for q : rnf_t do
    for j : line_t do
      for i : inst_t do
        if ent[q][j][i].phase = PH_WAIT_WAY then
          n := n + 1;
        endif;
      endfor;
    endfor;
  endfor;
  assert n < NUM_LINE "more set waiters than chain heads";
  ent[r][l][k].phase     := PH_WAIT_WAY;
  ent[r][l][k].wait_rank := n;
end;

procedure leave_set_wait(r : rnf_t; l : line_t; k : inst_t);
var rank : 0..NUM_LINE - 1;
begin
  rank := ent[r][l][k].wait_rank;
  for q : rnf_t do
    for j : line_t do
      for i : inst_t do
        if ent[q][j][i].phase = PH_WAIT_WAY & ent[q][j][i].wait_rank > rank then
          ent[q][j][i].wait_rank := ent[q][j][i].wait_rank - 1;
        endif;
      endfor;
    endfor;
  endfor;
  undefine ent[r][l][k].wait_rank;
end;

-- The first way to unpin is reserved for the oldest request waiting on the
-- set. The reservation is a pin, so a hit on that way waits as well.
procedure unpin();
var found : boolean;
begin
  sf.pin_valid := false;
  undefine sf.pin_bi;
  undefine sf.pin_req;
  undefine sf.pin_line;
  undefine sf.pin_inst;
  if sf.valid & !(exists o : rnf_t do sf.pres[o] endexists) then
    sf_invalidate();
  endif;

  found := false;
  for q : rnf_t do
    for l : line_t do
      for k : inst_t do
        if !found & ent[q][l][k].phase = PH_WAIT_WAY & ent[q][l][k].wait_rank = 0 then
          found := true;
          leave_set_wait(q, l, k);
          pin_request(q, l, k);
          ent[q][l][k].phase := PH_READY;
        endif;
      endfor;
    endfor;
  endfor;
end;

procedure advance_chain(l : line_t);
begin
  for q : rnf_t do
    for k : inst_t do
      if active(q, l, k) then
        assert ent[q][l][k].pos > 0 "chain head left twice";
        ent[q][l][k].pos := ent[q][l][k].pos - 1;
        if ent[q][l][k].pos = 0 then
          assert ent[q][l][k].phase = PH_CHAIN "chain head in a wrong phase";
          ent[q][l][k].phase := PH_READY;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure try_complete(r : rnf_t; l : line_t; k : inst_t);
begin
  alias e : ent[r][l][k] do
  if e.phase = PH_ACTIVE & !e.ack_pend & !e.mem_pend & !e.dat_pend &
     !(exists o : rnf_t do e.snp_pend[o] endexists) then
    assert e.pos = 0 "completion away from the chain head";
    undefine e;
    e.phase := PH_IDLE;
    if pinned_by(r, l, k) then
      unpin();
    endif;
    advance_chain(l);
  endif;
  endalias;
end;

-- The victim way is rewritten for the new line and its pin passes to the
-- request that caused the back-invalidation.
procedure bi_finish();
var r : rnf_t;
    l : line_t;
    k : inst_t;
begin
  r := bi.for_req;
  l := bi.for_line;
  k := bi.for_inst;
  advance_chain(bi.victim);
  undefine bi;
  bi.active := false;

  sf_write_empty(l);
  pin_request(r, l, k);
  decide(r, l, k);
  assert !ent[r][l][k].early "early read data left at the home";
  try_complete(r, l, k);
end;

procedure bi_try_finish();
begin
  if !bi.mem_pend & !(exists o : rnf_t do bi.snp_pend[o] endexists) then
    bi_finish();
  endif;
end;

procedure start_bi(r : rnf_t; l : line_t; k : inst_t);
var victim : line_t;
begin
  victim := sf.tag;
  assert !bi.active "second back-invalidation";
  for q : rnf_t do
    for j : inst_t do
      if active(q, victim, j) then
        assert ent[q][victim][j].phase = PH_CHAIN | ent[q][victim][j].phase = PH_READY |
               ent[q][victim][j].phase = PH_WAIT_WAY
               "back-invalidation of a line with a looked-up request";
        if ent[q][victim][j].phase = PH_WAIT_WAY then
          leave_set_wait(q, victim, j);
        endif;
        ent[q][victim][j].pos   := ent[q][victim][j].pos + 1;
        ent[q][victim][j].phase := PH_CHAIN;
      endif;
    endfor;
  endfor;

  bi.active   := true;
  bi.victim   := victim;
  bi.for_line := l;
  bi.for_req  := r;
  bi.for_inst := k;
  bi.mem_pend := false;
  pin_bi();
  ent[r][l][k].phase := PH_WAIT_BI;

  for o : rnf_t do
    bi.snp_pend[o] := sf.pres[o];
    if sf.pres[o] then
      send_snoop(o, victim, SNP_CLEAN_INVALID, true, o, 0);
    endif;
  endfor;
  bi_try_finish();
end;

function allocates(op : op_t) : boolean;
begin
  return op = OP_READ_SHARED | op = OP_READ_UNIQUE |
         op = OP_CLEAN_UNIQUE | op = OP_MAKE_UNIQUE;
end;

procedure lookup(r : rnf_t; l : line_t; k : inst_t);
var hit : boolean;
    pinned_other : boolean;
begin
  hit := sf.valid & sf.tag = l;
  pinned_other := sf.pin_valid & !pinned_by(r, l, k);

  if hit & pinned_other then
    wait_on_set(r, l, k);
  elsif hit then
    pin_request(r, l, k);
    decide(r, l, k);
    try_complete(r, l, k);
  elsif !allocates(ent[r][l][k].op) then
    decide(r, l, k);
    try_complete(r, l, k);
  elsif pinned_other then
    wait_on_set(r, l, k);
  elsif sf.valid then
    start_bi(r, l, k);
  else
    sf_write_empty(l);
    pin_request(r, l, k);
    decide(r, l, k);
    try_complete(r, l, k);
  endif;
end;

-- =============================================================================
-- Home message handlers
-- =============================================================================

procedure home_request(m : msg_t);
var depth : 0..CHAIN_MAX;
    k : inst_t;
begin
  if !active(m.rnf, m.line, 0) then
    k := 0;
  elsif !active(m.rnf, m.line, 1) then
    k := 1;
  else
    error "third request from one RN-F to one line";
  endif;

  depth := 0;
  for q : rnf_t do
    for j : inst_t do
      if active(q, m.line, j) then
        depth := depth + 1;
      endif;
    endfor;
  endfor;
  if bi.active & bi.victim = m.line then
    depth := depth + 1;
  endif;

  alias e : ent[m.rnf][m.line][k] do
  undefine e;
  e.op    := m.op;
  e.pos   := depth;
  e.early := false;
  if depth = 0 then
    e.phase := PH_READY;
  else
    e.phase := PH_CHAIN;
  endif;
  endalias;

  if depth = 0 then
    lookup(m.rnf, m.line, k);
  endif;
end;

procedure bi_snoop_response(m : msg_t);
begin
  if !bi.active | bi.victim != m.line | !bi.snp_pend[m.rnf] then
    error "unexpected snoop response for the back-invalidation";
  endif;
  bi.snp_pend[m.rnf] := false;
  if m.mtype = M_SNP_RESP & m.resp = CS_I then
    sf_remove(m.rnf);
  elsif m.mtype = M_SNP_RESP_DATA & m.resp = CS_I & m.pd then
    sf_remove(m.rnf);
    assert !bi.mem_pend "two dirty copies";
    bi.mem_pend := true;
    send_write_no_snp(m.line, true, m.rnf, 0, m.fresh);
  else
    error "unexpected answer to SnpCleanInvalid";
  endif;
  bi_try_finish();
end;

procedure read_shared_fwd_response(m : msg_t);
var r : rnf_t;
    l : line_t;
    k : inst_t;
begin
  r := m.req;
  l := m.line;
  k := m.inst;
  if m.mtype = M_SNP_RESP_FWDED & m.fwd = CS_SC & m.resp = CS_SD then
    sf_set_owner(m.rnf, true);
  elsif m.mtype = M_SNP_RESP_FWDED & m.fwd = CS_SC & m.resp = CS_SC then
    sf_clear_owner();
  elsif m.mtype = M_SNP_RESP & m.resp = CS_I then
    sf_remove(m.rnf);
    if others_present(r) then
      send_read_no_snp(r, l, k, CS_SC);
    else
      sf_set_owner(r, false);
      send_read_no_snp(r, l, k, CS_UC);
    endif;
  else
    error "unexpected answer to SnpSharedFwd";
  endif;
end;

procedure read_unique_fwd_response(m : msg_t);
begin
  if m.mtype = M_SNP_RESP_FWDED & m.resp = CS_I &
     (m.fwd = CS_UC | m.fwd = CS_UD) then
    sf_remove(m.rnf);
    sf_set_owner(m.req, m.fwd = CS_UD);
  elsif m.mtype = M_SNP_RESP & m.resp = CS_I then
    sf_remove(m.rnf);
    sf_set_owner(m.req, false);
    send_read_no_snp(m.req, m.line, m.inst, CS_UC);
  else
    error "unexpected answer to SnpUniqueFwd";
  endif;
end;

-- Invalidating snoops of ReadUnique, CleanUnique and MakeUnique
procedure invalidate_response(m : msg_t);
var r : rnf_t;
    l : line_t;
    k : inst_t;
    data_ok : boolean;
    m_out : msg_t;
begin
  r := m.req;
  l := m.line;
  k := m.inst;
  alias e : ent[r][l][k] do
  data_ok := e.snp = SNP_UNIQUE | e.snp = SNP_CLEAN_INVALID;
  if m.mtype = M_SNP_RESP & m.resp = CS_I then
    sf_remove(m.rnf);
  elsif m.mtype = M_SNP_RESP_DATA & m.resp = CS_I & m.pd & data_ok then
    sf_remove(m.rnf);
    assert !e.has_data "two dirty copies";
    e.has_data := true;
    e.fresh    := m.fresh;
  else
    error "unexpected answer to an invalidating snoop";
  endif;

  if !(exists o : rnf_t do e.snp_pend[o] endexists) then
    switch e.op
    case OP_READ_UNIQUE:
      if e.has_data then
        sf_set_owner(r, true);
        undefine m_out;
        m_out.mtype := M_COMP_DATA;
        m_out.line  := l;
        m_out.rnf   := r;
        m_out.inst  := k;
        m_out.resp  := CS_UD;
        m_out.pd    := true;
        m_out.fresh := e.fresh;
        send(m_out);
      else
        sf_set_owner(r, false);
        send_read_no_snp(r, l, k, CS_UC);
      endif;
    case OP_CLEAN_UNIQUE:
      if e.has_data then
        e.mem_pend := true;
        send_write_no_snp(l, false, r, k, e.fresh);
      else
        grant_clean_unique(r, l, k);
      endif;
    case OP_MAKE_UNIQUE:
      sf_set_owner(r, true);
      send_to_rnf(M_COMP, r, l, k, CS_UC);
    else
      error "invalidating snoop from a wrong opcode";
    endswitch;
  endif;
  endalias;
end;

procedure home_snoop_response(m : msg_t);
begin
  if m.bi then
    bi_snoop_response(m);
  else
    alias e : ent[m.req][m.line][m.inst] do
    if e.phase != PH_ACTIVE | !e.snp_pend[m.rnf] then
      error "unexpected snoop response";
    endif;
    e.snp_pend[m.rnf] := false;
    switch e.snp
    case SNP_SHARED_FWD:
      read_shared_fwd_response(m);
    case SNP_UNIQUE_FWD:
      read_unique_fwd_response(m);
    else
      invalidate_response(m);
    endswitch;
    try_complete(m.req, m.line, m.inst);
    endalias;
  endif;
end;

procedure home_comp_ack(m : msg_t);
begin
  alias e : ent[m.rnf][m.line][m.inst] do
  if e.phase != PH_ACTIVE | !e.ack_pend then
    error "unexpected CompAck";
  endif;
  e.ack_pend := false;
  try_complete(m.rnf, m.line, m.inst);
  endalias;
end;

procedure home_copyback_data(m : msg_t);
var r : rnf_t;
    l : line_t;
    k : inst_t;
begin
  r := m.rnf;
  l := m.line;
  k := m.inst;
  alias e : ent[r][l][k] do
  if e.phase != PH_ACTIVE | !e.dat_pend then
    error "unexpected CopyBackWrData";
  endif;
  e.dat_pend := false;

  if m.resp != CS_I & e.listed then
    switch e.op
    case OP_WRITE_BACK_FULL:
      sf_remove(r);
      if m.pd then
        e.mem_pend := true;
        send_write_no_snp(l, false, r, k, m.fresh);
      endif;
    case OP_WRITE_CLEAN_FULL:
      if m.resp = CS_UD then
        sf_set_owner(r, false);
      elsif m.resp = CS_SD & sf.owner_valid & sf.owner = r then
        sf_clear_owner();
      endif;
      if m.pd then
        e.mem_pend := true;
        send_write_no_snp(l, false, r, k, m.fresh);
      endif;
    case OP_WRITE_EVICT_FULL:
      if m.pd then
        error "WriteEvictFull with dirty data";
      endif;
      sf_remove(r);
    else
      error "CopyBackWrData for a wrong opcode";
    endswitch;
  endif;
  try_complete(r, l, k);
  endalias;
end;

procedure home_mem_comp(m : msg_t);
begin
  if m.bi then
    if !bi.active | !bi.mem_pend then
      error "unexpected memory Comp for the back-invalidation";
    endif;
    bi.mem_pend := false;
    bi_try_finish();
  else
    alias e : ent[m.req][m.line][m.inst] do
    if e.phase != PH_ACTIVE | !e.mem_pend then
      error "unexpected memory Comp";
    endif;
    e.mem_pend := false;
    if e.op = OP_CLEAN_UNIQUE then
      grant_clean_unique(m.req, m.line, m.inst);
    endif;
    try_complete(m.req, m.line, m.inst);
    endalias;
  endif;
end;

-- =============================================================================
-- Memory
-- =============================================================================

-- A WriteNoSnp updates memory and returns its Comp in one step.
procedure memory_message(m : msg_t);
begin
  mem_fresh[m.line] := m.fresh;
  home_mem_comp(m);
end;

-- =============================================================================
-- RN-F
-- =============================================================================

procedure rnf_snoop(m : msg_t);
var o : rnf_t;
    st : cstate_t;
    m_out : msg_t;
    fwd_m : msg_t;
begin
  o := m.rnf;
  st := cache[o][m.line].st;
  undefine m_out;
  m_out.line := m.line;
  m_out.rnf  := o;
  m_out.bi   := m.bi;
  if !m.bi then
    m_out.req  := m.req;
    m_out.inst := m.inst;
  endif;

  -- Forwarded data goes straight to the requester
  undefine fwd_m;
  fwd_m.mtype := M_COMP_DATA;
  fwd_m.line  := m.line;
  if !m.bi then
    fwd_m.rnf  := m.req;
    fwd_m.inst := m.inst;
  endif;
  fwd_m.pd := false;

  if st = CS_I | st = CS_UCE then
    m_out.mtype := M_SNP_RESP;
    m_out.resp  := CS_I;
    cache[o][m.line].st := CS_I;
    undefine cache[o][m.line].fresh;
  else
    switch m.snp
    case SNP_SHARED_FWD:
      fwd_m.resp  := CS_SC;
      fwd_m.fresh := cache[o][m.line].fresh;
      send(fwd_m);
      m_out.mtype := M_SNP_RESP_FWDED;
      m_out.fwd   := CS_SC;
      if st = CS_UD | st = CS_SD then
        m_out.resp := CS_SD;
      else
        m_out.resp := CS_SC;
      endif;
      cache[o][m.line].st := m_out.resp;
    case SNP_UNIQUE_FWD:
      fwd_m.fresh := cache[o][m.line].fresh;
      if st = CS_UD | st = CS_SD then
        fwd_m.resp := CS_UD;
        fwd_m.pd   := true;
      else
        fwd_m.resp := CS_UC;
      endif;
      send(fwd_m);
      m_out.mtype := M_SNP_RESP_FWDED;
      m_out.resp  := CS_I;
      m_out.fwd   := fwd_m.resp;
      cache[o][m.line].st := CS_I;
      undefine cache[o][m.line].fresh;
    case SNP_UNIQUE, SNP_CLEAN_INVALID:
      if st = CS_UD | st = CS_SD then
        m_out.mtype := M_SNP_RESP_DATA;
        m_out.pd    := true;
        m_out.fresh := cache[o][m.line].fresh;
      else
        m_out.mtype := M_SNP_RESP;
      endif;
      m_out.resp := CS_I;
      cache[o][m.line].st := CS_I;
      undefine cache[o][m.line].fresh;
    case SNP_MAKE_INVALID:
      m_out.mtype := M_SNP_RESP;
      m_out.resp  := CS_I;
      cache[o][m.line].st := CS_I;
      undefine cache[o][m.line].fresh;
    endswitch;
  endif;
  send(m_out);
end;

procedure rnf_ack(m : msg_t);
var m_out : msg_t;
begin
  undefine m_out;
  m_out.mtype := M_COMP_ACK;
  m_out.line  := m.line;
  m_out.rnf   := m.rnf;
  m_out.inst  := m.inst;
  home_comp_ack(m_out);
end;

procedure rnf_comp_data(m : msg_t);
begin
  alias c : cache[m.rnf][m.line] do
  if !(c.req = OP_READ_SHARED | c.req = OP_READ_UNIQUE) | c.st != CS_I then
    error "unexpected CompData";
  endif;
  if c.req = OP_READ_SHARED & m.resp != CS_SC & m.resp != CS_UC then
    error "ReadShared granted a wrong state";
  endif;
  if c.req = OP_READ_UNIQUE & m.resp != CS_UC & m.resp != CS_UD then
    error "ReadUnique granted a wrong state";
  endif;
  assert m.fresh "read returned stale data";
  c.st    := m.resp;
  c.fresh := m.fresh;
  c.req   := OP_NONE;
  rnf_ack(m);
  endalias;
end;

procedure rnf_comp(m : msg_t);
begin
  alias c : cache[m.rnf][m.line] do
  if c.req = OP_EVICT & m.resp = CS_I then
    c.req := OP_NONE;
  elsif c.req = OP_CLEAN_UNIQUE & m.resp = CS_UC then
    switch c.st
    case CS_SC:
      c.st := CS_UC;
    case CS_SD:
      c.st := CS_UD;
    case CS_I:
      c.st := CS_UCE;
    else
      error "CleanUnique completed in a wrong state";
    endswitch;
    c.req := OP_NONE;
    rnf_ack(m);
  elsif c.req = OP_MAKE_UNIQUE & m.resp = CS_UC then
    c.st    := CS_UD;
    c.fresh := true;
    c.req   := OP_NONE;
    make_others_stale(m.rnf, m.line);
    rnf_ack(m);
  else
    error "unexpected Comp";
  endif;
  endalias;
end;

procedure rnf_comp_dbid_resp(m : msg_t);
var m_out : msg_t;
begin
  alias c : cache[m.rnf][m.line] do
  if !(c.req = OP_WRITE_BACK_FULL | c.req = OP_WRITE_CLEAN_FULL |
       c.req = OP_WRITE_EVICT_FULL) then
    error "unexpected CompDBIDResp";
  endif;

  undefine m_out;
  m_out.mtype := M_CB_WR_DATA;
  m_out.line  := m.line;
  m_out.rnf   := m.rnf;
  m_out.inst  := m.inst;
  m_out.resp  := c.st;
  m_out.pd    := c.st = CS_UD | c.st = CS_SD;
  if has_data(c.st) then
    m_out.fresh := c.fresh;
  endif;
  home_copyback_data(m_out);

  if c.req = OP_WRITE_CLEAN_FULL then
    if c.st = CS_UD then
      c.st := CS_UC;
    elsif c.st = CS_SD then
      c.st := CS_SC;
    endif;
  else
    c.st := CS_I;
    undefine c.fresh;
  endif;
  c.req := OP_NONE;
  endalias;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  for r : rnf_t do
    for l : line_t do
      undefine cache[r][l];
      cache[r][l].st  := CS_I;
      cache[r][l].req := OP_NONE;
      for k : inst_t do
        undefine ent[r][l][k];
        ent[r][l][k].phase := PH_IDLE;
      endfor;
    endfor;
  endfor;
  undefine bi;
  bi.active := false;
  undefine sf;
  sf.valid := false;
  for r : rnf_t do
    sf.pres[r] := false;
  endfor;
  sf.owner_valid := false;
  sf.dirty       := false;
  sf.pin_valid   := false;
  for l : line_t do
    mem_fresh[l] := true;
  endfor;
  undefine ch;
  undefine mem_req;
end;

-- =============================================================================
-- RN-F rules
-- =============================================================================

ruleset r : rnf_t; l : line_t do

  -- Requests
  ruleset op : op_t do
    rule "issue request"
      cache[r][l].req = OP_NONE & op != OP_NONE & outstanding() < MAX_OUTSTANDING &
      ((op = OP_READ_SHARED      & cache[r][l].st = CS_I) |
       (op = OP_READ_UNIQUE      & cache[r][l].st = CS_I) |
       (op = OP_CLEAN_UNIQUE     & (cache[r][l].st = CS_SC | cache[r][l].st = CS_SD)) |
       (op = OP_MAKE_UNIQUE      & (cache[r][l].st = CS_I | cache[r][l].st = CS_SC |
                                    cache[r][l].st = CS_SD)) |
       (op = OP_EVICT            & (cache[r][l].st = CS_UC | cache[r][l].st = CS_SC |
                                    cache[r][l].st = CS_UCE)) |
       (op = OP_WRITE_BACK_FULL  & (cache[r][l].st = CS_UD | cache[r][l].st = CS_SD)) |
       (op = OP_WRITE_CLEAN_FULL & (cache[r][l].st = CS_UD | cache[r][l].st = CS_SD)) |
       (op = OP_WRITE_EVICT_FULL & cache[r][l].st = CS_UC))
    ==>
    var m : msg_t;
    begin
      undefine m;
      m.mtype := M_REQ;
      m.line  := l;
      m.rnf   := r;
      m.op    := op;
      cache[r][l].req := op;
      -- Evict is sent once the line is already dropped
      if op = OP_EVICT then
        cache[r][l].st := CS_I;
        undefine cache[r][l].fresh;
      endif;
      home_request(m);
    end;
  endruleset;

  -- Silent transitions
  rule "silent drop"
    (cache[r][l].st = CS_UC | cache[r][l].st = CS_SC | cache[r][l].st = CS_UCE) &
    (cache[r][l].req = OP_NONE | cache[r][l].req = OP_CLEAN_UNIQUE)
  ==>
  begin
    cache[r][l].st := CS_I;
    undefine cache[r][l].fresh;
  end;

  rule "store"
    (cache[r][l].st = CS_UC | cache[r][l].st = CS_UCE) &
    cache[r][l].req = OP_NONE
  ==>
  begin
    cache[r][l].st    := CS_UD;
    cache[r][l].fresh := true;
    make_others_stale(r, l);
  end;

endruleset;

-- =============================================================================
-- Home rules
-- =============================================================================

ruleset r : rnf_t; l : line_t; k : inst_t do
  rule "lookup"
    ent[r][l][k].phase = PH_READY
  ==>
  begin
    lookup(r, l, k);
  end;

  -- A read waiting for its back-invalidation may read memory through the home
  -- in any step, or wait and send a DMT read after the handover. The home
  -- keeps the data until the way is rewritten with the requester present.
  rule "early memory read"
    ent[r][l][k].phase = PH_WAIT_BI & !ent[r][l][k].early &
    (ent[r][l][k].op = OP_READ_SHARED | ent[r][l][k].op = OP_READ_UNIQUE)
  ==>
  begin
    ent[r][l][k].early := true;
    ent[r][l][k].fresh := mem_fresh[l];
  end;
endruleset;

-- =============================================================================
-- Delivery
-- =============================================================================

procedure deliver(m : msg_t);
begin
  switch m.mtype
  case M_SNP_RESP, M_SNP_RESP_DATA, M_SNP_RESP_FWDED:
    home_snoop_response(m);
  case M_WRITE_NO_SNP:
    memory_message(m);
  case M_SNP:
    rnf_snoop(m);
  case M_COMP:
    rnf_comp(m);
  case M_COMP_DBID_RESP:
    rnf_comp_dbid_resp(m);
  case M_COMP_DATA:
    rnf_comp_data(m);
  else
    error "message class without a receiver";
  endswitch;
end;

ruleset c : chan_t; r : rnf_t; l : line_t do
  rule "deliver"
    !isundefined(ch[c][r][l].mtype)
  ==>
  var m : msg_t;
  begin
    m := ch[c][r][l];
    undefine ch[c][r][l];
    deliver(m);
  end;
endruleset;

ruleset l : line_t do
  rule "memory request"
    !isundefined(mem_req[l].mtype)
  ==>
  var m : msg_t;
  begin
    m := mem_req[l];
    undefine mem_req[l];
    deliver(m);
  end;
endruleset;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "single unique holder"
  forall l : line_t do
    forall r : rnf_t do
      is_unique(cache[r][l].st) ->
        forall o : rnf_t do o = r | cache[o][l].st = CS_I endforall
    endforall
  endforall;

invariant "filter is a superset"
  forall l : line_t do
    forall r : rnf_t do
      cache[r][l].st != CS_I -> (sf.valid & sf.tag = l & sf.pres[r])
    endforall
  endforall;

invariant "owner hint is present"
  sf.owner_valid -> sf.pres[sf.owner];

invariant "cached data is the latest write"
  forall l : line_t do
    forall r : rnf_t do
      has_data(cache[r][l].st) -> cache[r][l].fresh
    endforall
  endforall;

liveness "every transaction can complete"
  !bi.active &
  (forall r : rnf_t do forall l : line_t do
     cache[r][l].req = OP_NONE &
     forall k : inst_t do ent[r][l][k].phase = PH_IDLE endforall
   endforall endforall) &
  (forall c : chan_t do forall r : rnf_t do forall l : line_t do
     isundefined(ch[c][r][l].mtype)
   endforall endforall endforall) &
  (forall l : line_t do
     isundefined(mem_req[l].mtype)
   endforall);
