-- =============================================================================
-- kun_rollback.m
-- Rollback handshake between sequencer, cores and buffers
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and rule switches
-- -----------------------------------------------------------------------------

const
  NUM_SLOTS    : 3;
  SB_DEPTH     : 2;
  RETRY_LIMIT  : 1;
  MAX_FAULTS   : 2;
  CTRL_DEPTH   : 3;
  DATA_DEPTH   : 2;
  SEQ_DEPTH    : 2;
  SBQ_DEPTH    : NUM_SLOTS + 1;

  -- Environment events, each at most once per run
  ENV_IRQ           : true;
  ENV_MODE          : true;
  ENV_HANG          : true;
  ENV_SLVERR        : true;
  ENV_REFUSE        : true;

  -- Rules under check. Each one set false reproduces a counterexample.
  RULE_FREEZE       : true;
  RULE_FLUSH        : true;
  RULE_HOLD_IRQ     : true;
  RULE_QUIESCE_CHK  : true;
  RULE_DRAIN_CHK    : true;
  RULE_DRAIN_CANCEL : true;
  RULE_BCAST_FIRST  : true;
  RULE_HOLD_MODE    : true;
  RULE_SQUASH_FIRST : true;
  RULE_TRAIL_LINE   : true;
  RULE_GRACE_WAIT   : true;

  -- Program: two stores, a normal load, a device load and an AMO, then end.
  -- The interrupt handler is one device load of its own.
  POS_END      : 5;
  MAX_COUNT    : 7;
  NUM_STORES   : 2;
  ACC_DEV      : 0;
  ACC_AMO      : 1;
  ACC_HANDLER  : 2;
  ACC_NONE     : 3;

type
  CoreId   : 0..1;
  SlotId   : 0..NUM_SLOTS-1;
  Count    : 0..MAX_COUNT;
  Pos      : 0..POS_END;
  StoreId  : 0..NUM_STORES-1;
  AccId    : 0..ACC_NONE;
  SbIdx    : 0..SB_DEPTH-1;
  SbCnt    : 0..SB_DEPTH;

  Kind     : enum { K_STORE, K_LOAD, K_DEV, K_AMO, K_END };

  Point : record
    cnt : Count;
    pos : Pos;
    inh : boolean;
  end;

  -- Sequencer to core, core to sequencer, responses to cores
  MsgType : enum { M_HALT, M_RESTORE, M_INV, M_RESUME,
                   M_HALT_ACK, M_INV_ACK,
                   M_LD_RSP, M_CHK_RSP,
                   M_VERIFIED, M_SQUASH };

  Msg : record
    kind  : MsgType;
    core  : CoreId;
    point : Point;
    acc   : AccId;
    slot  : SlotId;
    stale : boolean;
  end;

  CtrlQ : record
    n   : 0..CTRL_DEPTH;
    buf : array [0..CTRL_DEPTH-1] of Msg;
  end;

  DataQ : record
    n   : 0..DATA_DEPTH;
    buf : array [0..DATA_DEPTH-1] of Msg;
  end;

  SeqQ : record
    n   : 0..SEQ_DEPTH;
    buf : array [0..SEQ_DEPTH-1] of Msg;
  end;

  SbQ : record
    n   : 0..SBQ_DEPTH;
    buf : array [0..SBQ_DEPTH-1] of Msg;
  end;

  CoreState : enum { C_RUN, C_WAIT, C_HALTED };

  Core : record
    st       : CoreState;
    at       : Point;
    bad      : boolean;
    bad_at   : Count;
    unpres   : boolean;
    un_id    : StoreId;
    un_bad   : boolean;
    hung     : boolean;
    draining : boolean;
    stop     : Count;
  end;

  SlotState : enum { S_FREE, S_OPEN, S_CLOSED, S_VERIFIED };
  Crc       : enum { CRC_NONE, CRC_GOOD, CRC_BAD };

  Slot : record
    st       : SlotState;
    start    : Point;
    end_cnt  : Count;
    crc      : array [CoreId] of Crc;
    nst      : 0..NUM_STORES;
    ncmp     : 0..NUM_STORES;
    prog     : boolean;
  end;

  StoreCmp : enum { ST_NONE, ST_LPRES, ST_CMPD };

  SbEntry : record
    id       : StoreId;
    slot     : SlotId;
    verified : boolean;
    bad      : boolean;
    sent     : boolean;
  end;

  SeqState : enum { SQ_RUN, SQ_HALT, SQ_RESTORE, SQ_MODE_HALT, SQ_MODE_DRAIN,
                    SQ_SPLIT, SQ_ESC };

  IoState  : enum { IO_IDLE, IO_DEV, IO_AMO_RD, IO_AMO_WR };
  IrqLine  : enum { IRQ_IDLE, IRQ_HIGH, IRQ_CLEARED };

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- Cores and their channels
  core       : array [CoreId] of Core;
  ctrl_q     : array [CoreId] of CtrlQ;
  data_q     : array [CoreId] of DataQ;

  -- Sequencer
  seq        : SeqState;
  seq_q      : SeqQ;
  frozen     : boolean;
  grace      : boolean;
  trail_late : boolean;
  target     : SlotId;
  halt_sent  : array [CoreId] of boolean;
  halt_drain : array [CoreId] of boolean;
  acked      : array [CoreId] of boolean;
  inv_acked  : array [CoreId] of boolean;
  retry      : 0..RETRY_LIMIT;
  rb_phase   : 0..2;
  force_bnd  : boolean;
  mode_req   : boolean;
  fault_pair : boolean;

  -- Checkpoint slots, in order from bottom to top
  slot       : array [SlotId] of Slot;
  bottom     : SlotId;
  top        : SlotId;
  t_slot     : SlotId;
  latch_tgt  : SlotId;

  -- Store compare and store buffer
  st_cmp     : array [StoreId] of StoreCmp;
  st_slot    : array [StoreId] of SlotId;
  st_bad     : array [StoreId] of boolean;
  sb         : array [SbIdx] of SbEntry;
  sb_n       : SbCnt;
  sb_q       : SbQ;

  -- Checked accesses and replay buffer
  chk_req    : array [CoreId] of AccId;
  chk_bad    : array [CoreId] of boolean;
  io         : IoState;
  io_acc     : AccId;
  io_slot    : SlotId;
  io_cnt     : Count;
  io_stale   : boolean;
  rb_valid   : boolean;
  rb_acc     : AccId;
  rb_slot    : SlotId;
  replay_due   : boolean;

  -- Bus
  bus_ld     : boolean;
  bus_wq     : array [SbIdx] of StoreId;
  bus_wn     : SbCnt;

  -- Interrupt line and the count at which the leading core took it
  irq        : IrqLine;
  irq_at     : Count;
  irq_at_ok  : boolean;

  -- Environment budgets
  faults     : 0..MAX_FAULTS;
  hangs      : 0..1;
  slverrs    : 0..1;
  refusals   : 0..1;
  calm       : boolean;

  -- Memory observer
  mem_next   : 0..NUM_STORES;
  st_ver     : array [StoreId] of boolean;
  performed  : array [0..2] of 0..2;

-- -----------------------------------------------------------------------------
-- Program
-- -----------------------------------------------------------------------------

function kind_of(p : Point) : Kind;
begin
  if p.inh then return K_DEV; endif;
  switch p.pos
    case 0, 3: return K_STORE;
    case 1:    return K_LOAD;
    case 2:    return K_DEV;
    case 4:    return K_AMO;
    else       return K_END;
  endswitch;
end;

function acc_of(p : Point) : AccId;
begin
  if p.inh then return ACC_HANDLER; endif;
  if p.pos = 2 then return ACC_DEV; endif;
  return ACC_AMO;
end;

function store_of(p : Point) : StoreId;
begin
  if p.pos = 0 then return 0; endif;
  return 1;
end;

-- -----------------------------------------------------------------------------
-- Channels
-- -----------------------------------------------------------------------------

procedure ctrl_send(c : CoreId; m : Msg);
begin
  assert ctrl_q[c].n < CTRL_DEPTH "control channel overflow";
  ctrl_q[c].buf[ctrl_q[c].n] := m;
  ctrl_q[c].n := ctrl_q[c].n + 1;
end;

procedure ctrl_pop(c : CoreId);
begin
  for i : 0..CTRL_DEPTH-2 do
    if i + 1 < ctrl_q[c].n then
      ctrl_q[c].buf[i] := ctrl_q[c].buf[i + 1];
    endif;
  endfor;
  ctrl_q[c].n := ctrl_q[c].n - 1;
  undefine ctrl_q[c].buf[ctrl_q[c].n];
end;

procedure data_send(c : CoreId; m : Msg);
begin
  assert data_q[c].n < DATA_DEPTH "data channel overflow";
  data_q[c].buf[data_q[c].n] := m;
  data_q[c].n := data_q[c].n + 1;
end;

procedure data_pop(c : CoreId);
begin
  for i : 0..DATA_DEPTH-2 do
    if i + 1 < data_q[c].n then
      data_q[c].buf[i] := data_q[c].buf[i + 1];
    endif;
  endfor;
  data_q[c].n := data_q[c].n - 1;
  undefine data_q[c].buf[data_q[c].n];
end;

procedure data_flush(c : CoreId);
begin
  data_q[c].n := 0;
  undefine data_q[c].buf;
end;

procedure seq_send(m : Msg);
begin
  assert seq_q.n < SEQ_DEPTH "sequencer channel overflow";
  seq_q.buf[seq_q.n] := m;
  seq_q.n := seq_q.n + 1;
end;

procedure seq_pop();
begin
  for i : 0..SEQ_DEPTH-2 do
    if i + 1 < seq_q.n then
      seq_q.buf[i] := seq_q.buf[i + 1];
    endif;
  endfor;
  seq_q.n := seq_q.n - 1;
  undefine seq_q.buf[seq_q.n];
end;

procedure sb_send(m : Msg);
begin
  assert sb_q.n < SBQ_DEPTH "store buffer channel overflow";
  sb_q.buf[sb_q.n] := m;
  sb_q.n := sb_q.n + 1;
end;

procedure sb_pop();
begin
  for i : 0..SBQ_DEPTH-2 do
    if i + 1 < sb_q.n then
      sb_q.buf[i] := sb_q.buf[i + 1];
    endif;
  endfor;
  sb_q.n := sb_q.n - 1;
  undefine sb_q.buf[sb_q.n];
end;

procedure send_simple(c : CoreId; k : MsgType);
var m : Msg;
begin
  undefine m;
  m.kind := k;
  m.core := c;
  ctrl_send(c, m);
end;

-- Response to the leading core now and to the trailing core through the
-- skew delay line, tagged with the count of the instruction it answers
procedure respond(k : MsgType; a : AccId; cnt : Count; g : boolean);
var m : Msg;
begin
  undefine m;
  m.kind := k;
  m.acc := a;
  m.point.cnt := cnt;
  m.point.pos := 0;
  m.point.inh := false;
  m.stale := g;
  -- The trailing core resumes skew cycles after the leading core, and the
  -- delay line carries it what the leading core received meanwhile
  for c : CoreId do
    if !RULE_FLUSH
       | ((seq = SQ_RUN | seq = SQ_MODE_HALT)
          & (!acked[c] | (c = 1 & trail_late & RULE_TRAIL_LINE))) then
      m.core := c;
      data_send(c, m);
    endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Checkpoint slots
-- -----------------------------------------------------------------------------

function next_slot(s : SlotId) : SlotId;
begin
  return (s + 1) % NUM_SLOTS;
end;

function has_open() : boolean;
begin
  return slot[top].st = S_OPEN;
end;

function open_empty() : boolean;
begin
  return has_open() & slot[top].start.cnt = core[0].at.cnt;
end;

-- A freed slot is reopened only after its verified broadcast has reached
-- the store buffer
function reusable(s : SlotId) : boolean;
begin
  return slot[s].st = S_FREE
         & (!RULE_BCAST_FIRST
            | forall i : 0..SBQ_DEPTH-1 do
                i < sb_q.n -> !(sb_q.buf[i].kind = M_VERIFIED & sb_q.buf[i].slot = s)
              endforall);
end;

-- A boundary can be placed when it closes nothing or a slot is free
function boundary_ok() : boolean;
begin
  return open_empty() | (has_open() & reusable(next_slot(top)));
end;

procedure trail_close();
begin
  while slot[t_slot].st != S_FREE & slot[t_slot].st != S_OPEN
        & slot[t_slot].crc[1] = CRC_NONE
        & core[1].at.cnt = slot[t_slot].end_cnt do
    slot[t_slot].crc[1] := (core[1].bad ? CRC_BAD : CRC_GOOD);
    t_slot := next_slot(t_slot);
  endwhile;
end;

procedure close_open();
begin
  slot[top].st := S_CLOSED;
  slot[top].end_cnt := core[0].at.cnt;
  slot[top].crc[0] := (core[0].bad ? CRC_BAD : CRC_GOOD);
  if rb_phase = 1 then
    rb_phase := 2;
  endif;
end;

procedure open_slot(s : SlotId);
begin
  slot[s].st := S_OPEN;
  slot[s].start := core[0].at;
  undefine slot[s].end_cnt;
  slot[s].crc[0] := CRC_NONE;
  slot[s].crc[1] := CRC_NONE;
  slot[s].nst := 0;
  slot[s].ncmp := 0;
  slot[s].prog := (rb_phase != 1);
end;

-- Boundary at the leading core's current count; an empty epoch stays open
procedure boundary();
begin
  assert boundary_ok() "boundary without a free slot";
  if !open_empty() then
    close_open();
    top := next_slot(top);
    open_slot(top);
    trail_close();
  endif;
end;

-- The bottom slot meets its verify condition
function verify_ready(s : SlotId) : boolean;
begin
  return slot[s].st = S_CLOSED
         & slot[s].crc[0] = CRC_GOOD & slot[s].crc[1] = CRC_GOOD
         & slot[s].ncmp = slot[s].nst;
end;

-- -----------------------------------------------------------------------------
-- Detection, halt and escalation
-- -----------------------------------------------------------------------------

-- The trailing core's resume, skew cycles after the leading core's. The
-- rollback ended with the leading core's resume.
procedure resume_trailing();
begin
  send_simple(1, M_RESUME);
  halt_sent[1] := false;
  halt_drain[1] := false;
  acked[1] := false;
  inv_acked[1] := false;
  trail_late := false;
end;

procedure halt_core(c : CoreId);
begin
  if c = 1 & trail_late then
    resume_trailing();
  endif;
  if !halt_sent[c] then
    halt_sent[c] := true;
    send_simple(c, M_HALT);
  endif;
end;

procedure squash_all();
var m : Msg;
begin
  undefine m;
  m.kind := M_SQUASH;
  m.core := 0;
  sb_send(m);
end;

procedure escalate();
begin
  fault_pair := true;
  frozen := true;
  grace := false;
  halt_drain[0] := false;
  halt_drain[1] := false;
  halt_core(0);
  halt_core(1);
  if seq != SQ_ESC then
    squash_all();
  endif;
  seq := SQ_ESC;
end;

-- Detection. Verification stops with the timing of an escalation, so the
-- bottom slot still verifies when its condition already holds, and the
-- target is the slot above it.
procedure latch();
begin
  if seq = SQ_RUN | seq = SQ_MODE_HALT | seq = SQ_MODE_DRAIN then
    if trail_late then
      resume_trailing();
    endif;
    if RULE_FREEZE then
      frozen := true;
    endif;
    grace := verify_ready(bottom);
    if grace then
      target := next_slot(bottom);
    else
      target := bottom;
    endif;
    latch_tgt := target;
    if RULE_DRAIN_CANCEL then
      halt_drain[0] := false;
      halt_drain[1] := false;
    endif;
    -- responses still in the delay line toward the trailing core are dropped
    if RULE_FLUSH then
      data_flush(1);
    endif;
    if retry >= RETRY_LIMIT then
      escalate();
    else
      retry := retry + 1;
      seq := SQ_HALT;
      halt_core(0);
      halt_core(1);
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Store buffer
-- -----------------------------------------------------------------------------

procedure sb_alloc(id : StoreId; s : SlotId; b : boolean);
begin
  assert sb_n < SB_DEPTH "store buffer overflow";
  sb[sb_n].id := id;
  sb[sb_n].slot := s;
  sb[sb_n].verified := false;
  sb[sb_n].bad := b;
  sb[sb_n].sent := false;
  sb_n := sb_n + 1;
end;

procedure sb_free_head();
begin
  for i : 0..SB_DEPTH-2 do
    if i + 1 < sb_n then
      sb[i] := sb[i + 1];
    endif;
  endfor;
  sb_n := sb_n - 1;
  undefine sb[sb_n];
end;

-- End of a run: the program ended, the mode switched, or the fault pair rose
-- and every verified store has drained
function program_done() : boolean;
begin
  return seq = SQ_RUN & kind_of(core[0].at) = K_END & kind_of(core[1].at) = K_END
         & open_empty() & bottom = top & sb_n = 0 & bus_wn = 0 & sb_q.n = 0;
end;

function finished() : boolean;
begin
  return (program_done() & irq != IRQ_HIGH)
         | seq = SQ_SPLIT
         | (seq = SQ_ESC & sb_q.n = 0 & bus_wn = 0
            & forall i : SbIdx do i < sb_n -> !sb[i].verified endforall);
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------

startstate "reset"
begin
  undefine core;
  for c : CoreId do
    core[c].st := C_RUN;
    core[c].at.cnt := 0;
    core[c].at.pos := 0;
    core[c].at.inh := false;
    core[c].bad := false;
    core[c].unpres := false;
    core[c].hung := false;
    core[c].draining := false;
    ctrl_q[c].n := 0;
    undefine ctrl_q[c].buf;
    data_q[c].n := 0;
    undefine data_q[c].buf;
    halt_sent[c] := false;
    halt_drain[c] := false;
    acked[c] := false;
    inv_acked[c] := false;
    chk_req[c] := ACC_NONE;
    chk_bad[c] := false;
  endfor;

  seq := SQ_RUN;
  seq_q.n := 0;
  undefine seq_q.buf;
  frozen := false;
  grace := false;
  trail_late := false;
  undefine target;
  undefine latch_tgt;
  retry := 0;
  rb_phase := 0;
  force_bnd := false;
  mode_req := false;
  fault_pair := false;

  undefine slot;
  for s : SlotId do
    slot[s].st := S_FREE;
  endfor;
  bottom := 0;
  top := 0;
  t_slot := 0;
  open_slot(0);

  for i : StoreId do
    st_cmp[i] := ST_NONE;
    st_ver[i] := false;
  endfor;
  undefine st_slot;
  undefine st_bad;
  undefine sb;
  sb_n := 0;
  sb_q.n := 0;
  undefine sb_q.buf;

  io := IO_IDLE;
  io_acc := ACC_NONE;
  undefine io_slot;
  undefine io_cnt;
  undefine io_stale;
  rb_valid := false;
  undefine rb_acc;
  undefine rb_slot;
  replay_due := false;

  bus_ld := false;
  undefine bus_wq;
  bus_wn := 0;

  irq := IRQ_IDLE;
  undefine irq_at;
  irq_at_ok := false;

  faults := 0;
  hangs := 0;
  slverrs := 0;
  refusals := 0;
  calm := false;
  mem_next := 0;
  for a : 0..2 do
    performed[a] := 0;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Cores
-- -----------------------------------------------------------------------------

-- Retire one instruction, or issue the load or checked access it needs
ruleset c : CoreId do
  rule "core retire or issue"
    !core[c].hung
    & core[c].st = C_RUN
    & kind_of(core[c].at) != K_END
    & (c = 1 | !core[0].draining)
    & (c = 0 | core[1].at.cnt < core[0].at.cnt
       | (core[1].at.cnt = core[0].at.cnt & core[0].st = C_WAIT))
    & (c = 0 | !irq_at_ok | core[1].at.cnt != irq_at)
    & (c = 1 | boundary_ok()
       | (kind_of(core[0].at) != K_DEV & kind_of(core[0].at) != K_AMO
          & !force_bnd))
  ==>
  var k : Kind;
  begin
    k := kind_of(core[c].at);
    switch k
      case K_STORE:
        if !core[c].unpres then
          core[c].unpres := true;
          core[c].un_id := store_of(core[c].at);
          core[c].un_bad := core[c].bad;
          if c = 0 then
            st_slot[store_of(core[c].at)] := top;
            slot[top].nst := slot[top].nst + 1;
          endif;
          core[c].at.cnt := core[c].at.cnt + 1;
          core[c].at.pos := core[c].at.pos + 1;
          if c = 0 & force_bnd then
            force_bnd := false;
            boundary();
          endif;
          if c = 1 then trail_close(); endif;
        endif;
      case K_LOAD:
        -- no new read is issued from detection until the resume
        if c = 0 & (seq = SQ_RUN | seq = SQ_MODE_HALT) then
          assert !bus_ld "second normal load outstanding";
          bus_ld := true;
        endif;
        core[c].st := C_WAIT;
      case K_DEV, K_AMO:
        if c = 0 then
          boundary();
        endif;
        chk_req[c] := acc_of(core[c].at);
        chk_bad[c] := core[c].bad;
        core[c].st := C_WAIT;
    endswitch;
  end;

  -- Present a retired store on the data port
  -- From detection to the resume the leading core's requests are not taken,
  -- and the trailing core's are taken and discarded without a compare.
  rule "core present store"
    !core[c].hung & core[c].unpres & core[c].st != C_HALTED
    & (c = 1 | (sb_n < SB_DEPTH & seq != SQ_HALT & seq != SQ_RESTORE))
    & (c = 0 | st_cmp[core[c].un_id] = ST_LPRES | seq = SQ_HALT | seq = SQ_RESTORE)
  ==>
  var id : StoreId;
  begin
    id := core[c].un_id;
    core[c].unpres := false;
    if c = 1 & (seq = SQ_HALT | seq = SQ_RESTORE) then
      -- discarded
    elsif c = 0 then
      st_cmp[id] := ST_LPRES;
      st_bad[id] := core[c].un_bad;
      sb_alloc(id, st_slot[id], core[c].un_bad);
    else
      if st_bad[id] | core[c].un_bad then
        latch();
      else
        st_cmp[id] := ST_CMPD;
        slot[st_slot[id]].ncmp := slot[st_slot[id]].ncmp + 1;
      endif;
    endif;
  end;

  -- Take the interrupt: the leading core at a boundary, the trailing core at
  -- the same retirement count
  rule "core take interrupt"
    !core[c].hung & core[c].st = C_RUN & !core[c].at.inh
    & (c = 1 | (!core[0].draining & ENV_IRQ & irq = IRQ_HIGH & !irq_at_ok & !(RULE_HOLD_IRQ & replay_due)
                & seq = SQ_RUN & boundary_ok()))
    & (c = 0 | (irq_at_ok & core[1].at.cnt = irq_at))
  ==>
  begin
    if c = 0 then
      boundary();
      irq_at := core[0].at.cnt;
      irq_at_ok := true;
    else
      irq_at_ok := false;
      undefine irq_at;
    endif;
    core[c].at.cnt := core[c].at.cnt + 1;
    core[c].at.inh := true;
    if c = 1 then trail_close(); endif;
  end;

  -- Response from the subsystem. The trailing core sees it skew cycles after
  -- the leading core, at the same instruction.
  rule "core data message"
    data_q[c].n > 0 & !core[c].hung
    & (c = 0 | (core[1].st = C_WAIT & core[1].at.cnt = data_q[1].buf[0].point.cnt
                & core[0].at.cnt > core[1].at.cnt))
  ==>
  var m : Msg;
  begin
    m := data_q[c].buf[0];
    data_pop(c);
    if core[c].st != C_WAIT then
      error "response to a core that is not waiting";
    endif;
    if m.point.cnt != core[c].at.cnt | m.stale then
      error "stale response delivered";
    endif;
    switch m.kind
      case M_LD_RSP:
        if kind_of(core[c].at) != K_LOAD then
          error "load response to a checked access";
        endif;
      case M_CHK_RSP:
        if kind_of(core[c].at) = K_LOAD | m.acc != acc_of(core[c].at) then
          error "checked response to another access";
        endif;
        if c = 0 & replay_due then
          replay_due := false;
        endif;
      else
        error "unexpected message on the data channel";
    endswitch;
    core[c].st := C_RUN;
    if core[c].at.inh then
      core[c].at.inh := false;
    else
      core[c].at.pos := core[c].at.pos + 1;
    endif;
    core[c].at.cnt := core[c].at.cnt + 1;
    if c = 0 & (m.kind = M_CHK_RSP | force_bnd) then
      force_bnd := false;
      if boundary_ok() then
        boundary();
      else
        -- no free slot: the boundary waits at the next retire
        force_bnd := true;
      endif;
    endif;
    if c = 1 then trail_close(); endif;
  end;

  -- Control message from the sequencer
  rule "core control message"
    ctrl_q[c].n > 0 & !core[c].hung
  ==>
  var m : Msg;
  begin
    m := ctrl_q[c].buf[0];
    ctrl_pop(c);
    switch m.kind
      case M_HALT:
        if core[c].st = C_HALTED | core[c].draining then
          error "halt request to a halted core";
        endif;
        if halt_drain[c] then
          core[c].draining := true;
          if c = 1 then
            core[c].stop := m.point.cnt;
          endif;
        else
          core[c].st := C_HALTED;
          core[c].unpres := false;
          if RULE_FLUSH then
            data_flush(c);
          endif;
          m.kind := M_HALT_ACK;
          m.core := c;
          m.point := core[c].at;
          seq_send(m);
        endif;
      case M_RESTORE:
        if core[c].st != C_HALTED then
          error "restore to a running core";
        endif;
        core[c].at := m.point;
        core[c].bad := false;
        core[c].unpres := false;
        undefine core[c].bad_at;
        undefine core[c].un_id;
        undefine core[c].un_bad;
      case M_INV:
        if core[c].st != C_HALTED then
          error "invalidate to a running core";
        endif;
        m.kind := M_INV_ACK;
        m.core := c;
        seq_send(m);
      case M_RESUME:
        if core[c].st != C_HALTED then
          error "resume to a running core";
        endif;
        core[c].st := C_RUN;
        undefine core[c].stop;
      else
        error "unexpected message on the control channel";
    endswitch;
  end;

  -- Draining halt: stop once every retired store is presented and no
  -- checked access is between presentation and completion
  rule "core drain stop"
    !core[c].hung & core[c].draining & core[c].st != C_HALTED
    & (!halt_drain[c]
       | (!core[c].unpres
          & (c = 0 | core[1].at.cnt = core[1].stop)
          & (!RULE_DRAIN_CHK | core[c].st != C_WAIT
             | kind_of(core[c].at) = K_LOAD)))
  ==>
  var m : Msg;
  begin
    core[c].st := C_HALTED;
    core[c].draining := false;
    core[c].unpres := false;
    undefine core[c].stop;
    if RULE_FLUSH then
      data_flush(c);
    endif;
    undefine m;
    m.kind := M_HALT_ACK;
    m.core := c;
    m.point := core[c].at;
    seq_send(m);
  end;

  -- Transient fault: the core's state differs from here on
  rule "fault"
    !calm & faults < MAX_FAULTS & !core[c].bad & !core[c].hung
    & (core[c].st = C_RUN | core[c].st = C_WAIT)
    & kind_of(core[c].at) != K_END
  ==>
  begin
    faults := faults + 1;
    core[c].bad := true;
    core[c].bad_at := core[c].at.cnt;
  end;

  -- A core that never acknowledges a halt or invalidate request
  rule "core hangs"
    !calm & ENV_HANG & hangs = 0 & !core[c].hung & ctrl_q[c].n > 0
    & (ctrl_q[c].buf[0].kind = M_HALT | ctrl_q[c].buf[0].kind = M_INV)
  ==>
  begin
    hangs := 1;
    core[c].hung := true;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Policy, signature and checkpoint
-- -----------------------------------------------------------------------------

rule "policy close at end"
  core[0].st = C_RUN & kind_of(core[0].at) = K_END & !open_empty()
  & boundary_ok() & seq = SQ_RUN
==>
begin
  boundary();
end;

rule "verify and commit"
  (!frozen | grace) & seq != SQ_ESC & verify_ready(bottom)
==>
var m : Msg;
begin
  grace := false;
  for i : StoreId do
    if st_cmp[i] = ST_CMPD & st_slot[i] = bottom then
      st_ver[i] := true;
      st_cmp[i] := ST_NONE;
    endif;
  endfor;
  undefine m;
  m.kind := M_VERIFIED;
  m.core := 0;
  m.slot := bottom;
  sb_send(m);
  if rb_valid & rb_slot = bottom then
    rb_valid := false;
    undefine rb_acc;
    undefine rb_slot;
  endif;
  if slot[bottom].prog then
    retry := 0;
    rb_phase := 0;
  endif;
  undefine slot[bottom];
  slot[bottom].st := S_FREE;
  bottom := next_slot(bottom);
end;

rule "signature mismatch"
  exists s : SlotId do
    slot[s].st = S_CLOSED
    & slot[s].crc[0] != CRC_NONE & slot[s].crc[1] != CRC_NONE
    & !(slot[s].crc[0] = CRC_GOOD & slot[s].crc[1] = CRC_GOOD)
  endexists
  & (seq = SQ_RUN | seq = SQ_MODE_HALT | seq = SQ_MODE_DRAIN)
==>
begin
  latch();
end;

-- A faulty core's fetch stream differs from the other core's at any time
rule "fetch compare mismatch"
  exists c : CoreId do
    core[c].bad & core[c].st != C_HALTED
  endexists
  & (seq = SQ_RUN | seq = SQ_MODE_HALT | seq = SQ_MODE_DRAIN)
==>
begin
  latch();
end;

-- -----------------------------------------------------------------------------
-- io unit: checked accesses and replay buffer
-- -----------------------------------------------------------------------------

rule "io start checked access"
  io = IO_IDLE & chk_req[0] != ACC_NONE & chk_req[1] != ACC_NONE
  & (seq = SQ_RUN | seq = SQ_MODE_HALT)
  & bottom = top
  & (chk_req[0] != ACC_AMO | mem_next = NUM_STORES)
==>
var a : AccId;
begin
  a := chk_req[0];
  if chk_bad[0] | chk_bad[1] | chk_req[1] != a then
    latch();
  elsif rb_valid & rb_slot = top then
    if rb_acc != a then
      -- re-executed access differs from its replay entry
      latch();
    else
      chk_req[0] := ACC_NONE;
      chk_req[1] := ACC_NONE;
      respond(M_CHK_RSP, a, core[0].at.cnt, false);
    endif;
  else
    io_acc := a;
    io_slot := top;
    io_cnt := core[0].at.cnt;
    io_stale := false;
    if a = ACC_AMO then
      io := IO_AMO_RD;
    else
      io := IO_DEV;
      assert performed[a] = 0 "device load performed twice";
      performed[a] := performed[a] + 1;
      if a = ACC_HANDLER then
        irq := IRQ_CLEARED;
      endif;
    endif;
  endif;
end;

-- Completion of the access on the bus
procedure io_complete();
begin
  rb_valid := true;
  rb_acc := io_acc;
  rb_slot := io_slot;
  if seq = SQ_RUN | seq = SQ_MODE_HALT then
    chk_req[0] := ACC_NONE;
    chk_req[1] := ACC_NONE;
    respond(M_CHK_RSP, io_acc, io_cnt, io_stale);
  endif;
  io := IO_IDLE;
  io_acc := ACC_NONE;
  undefine io_slot;
  undefine io_cnt;
  undefine io_stale;
end;

procedure io_abandon();
begin
  io := IO_IDLE;
  io_acc := ACC_NONE;
  undefine io_slot;
  undefine io_cnt;
  undefine io_stale;
end;

rule "bus device read response"
  io = IO_DEV
==>
begin
  if seq = SQ_ESC then
    io_abandon();
  else
    io_complete();
  endif;
end;

rule "bus exclusive read response"
  io = IO_AMO_RD
==>
begin
  if seq = SQ_RUN | seq = SQ_MODE_HALT then
    io := IO_AMO_WR;
  else
    -- write never issued: memory unchanged
    io_abandon();
  endif;
end;

ruleset ok : boolean do
  rule "bus exclusive write response"
    io = IO_AMO_WR & (ok | (!calm & ENV_REFUSE & refusals = 0))
  ==>
  begin
    if ok then
      assert performed[ACC_AMO] = 0 "atomic performed twice";
      performed[ACC_AMO] := performed[ACC_AMO] + 1;
      if seq = SQ_ESC then
        io_abandon();
      else
        io_complete();
      endif;
    else
      refusals := 1;
      if seq = SQ_RUN | seq = SQ_MODE_HALT then
        io := IO_AMO_RD;
      else
        io_abandon();
      endif;
    endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Normal load on the bus
-- -----------------------------------------------------------------------------

rule "bus load response"
  bus_ld
==>
begin
  bus_ld := false;
  if seq = SQ_RUN | seq = SQ_MODE_HALT | !RULE_FLUSH then
    if core[0].st = C_WAIT then
      respond(M_LD_RSP, ACC_NONE, core[0].at.cnt, false);
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Store buffer and its writes
-- -----------------------------------------------------------------------------

rule "store buffer message"
  sb_q.n > 0
==>
var m : Msg;
var keep : SbCnt;
begin
  m := sb_q.buf[0];
  sb_pop();
  switch m.kind
    case M_VERIFIED:
      for i : SbIdx do
        if i < sb_n then
          if sb[i].slot = m.slot then
            sb[i].verified := true;
          endif;
        endif;
      endfor;
    case M_SQUASH:
      keep := 0;
      for i : SbIdx do
        if i < sb_n then
          if sb[i].verified then
            assert keep = i "unverified entry below a verified one";
            keep := keep + 1;
          endif;
        endif;
      endfor;
      for i : SbIdx do
        if i >= keep & i < sb_n then
          if st_ver[sb[i].id] then
            error "squash dropped a verified store";
          endif;
          undefine sb[i];
        endif;
      endfor;
      sb_n := keep;
    else
      error "unexpected message at the store buffer";
  endswitch;
end;

rule "store buffer drain"
  exists i : SbIdx do
    i < sb_n & !sb[i].sent & sb[i].verified
    & forall j : SbIdx do j < i -> sb[j].sent endforall
  endexists
  & bus_wn < SB_DEPTH
==>
begin
  for i : SbIdx do
    if i < sb_n then
      if !sb[i].sent & sb[i].verified
         & forall j : SbIdx do j < i -> sb[j].sent endforall then
        sb[i].sent := true;
        assert st_ver[sb[i].id] "store reached AXI before its epoch verified";
        assert !sb[i].bad "store with faulty data reached AXI";
        assert sb[i].id = mem_next "store written out of order or twice";
        mem_next := mem_next + 1;
        bus_wq[bus_wn] := sb[i].id;
        bus_wn := bus_wn + 1;
      endif;
    endif;
  endfor;
end;

ruleset err : boolean do
  rule "bus write response"
    bus_wn > 0 & (!err | (!calm & ENV_SLVERR & slverrs = 0))
  ==>
  begin
    assert sb_n > 0 & sb[0].sent & sb[0].id = bus_wq[0] "write response out of order";
    for i : 0..SB_DEPTH-2 do
      if i + 1 < bus_wn then
        bus_wq[i] := bus_wq[i + 1];
      endif;
    endfor;
    bus_wn := bus_wn - 1;
    undefine bus_wq[bus_wn];
    sb_free_head();
    if err then
      slverrs := 1;
      escalate();
    endif;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Sequencer
-- -----------------------------------------------------------------------------

rule "sequencer message"
  seq_q.n > 0
==>
var m : Msg;
var resp : Msg;
begin
  m := seq_q.buf[0];
  seq_pop();
  switch m.kind
    case M_HALT_ACK:
      if !halt_sent[m.core] | acked[m.core] then
        error "halt acknowledge without a request";
      endif;
      acked[m.core] := true;
      if seq = SQ_MODE_HALT & m.core = 0 & halt_drain[0] then
        -- the trailing core's halt is the leading core's, skew cycles later,
        -- so it follows a resume still on its way
        if trail_late then
          resume_trailing();
        endif;
        halt_drain[1] := true;
        halt_sent[1] := true;
        undefine resp;
        resp.kind := M_HALT;
        resp.core := 1;
        resp.point := m.point;
        ctrl_send(1, resp);
      elsif seq = SQ_HALT & m.core = 0 & !halt_sent[1] then
        halt_core(1);
      endif;
      if seq = SQ_MODE_HALT & acked[0] & acked[1] then
        seq := SQ_MODE_DRAIN;
      endif;
    case M_INV_ACK:
      if seq != SQ_RESTORE & seq != SQ_ESC then
        error "invalidate acknowledge outside a restore";
      endif;
      inv_acked[m.core] := true;
    else
      error "unexpected message at the sequencer";
  endswitch;
end;

rule "mode change request"
  !calm & ENV_MODE & !mode_req & seq = SQ_RUN & !fault_pair
==>
begin
  mode_req := true;
end;

rule "sequencer start draining halt"
  mode_req & seq = SQ_RUN & !(RULE_HOLD_MODE & replay_due)
==>
begin
  seq := SQ_MODE_HALT;
  halt_drain[0] := true;
  halt_core(0);
end;

rule "policy close for mode change"
  seq = SQ_MODE_DRAIN & has_open() & !open_empty()
==>
begin
  close_open();
  trail_close();
end;

rule "sequencer switch mode"
  seq = SQ_MODE_DRAIN
  & forall s : SlotId do
      slot[s].st = S_FREE | (s = top & open_empty())
    endforall
  & sb_n = 0 & sb_q.n = 0 & bus_wn = 0 & !bus_ld
  & io = IO_IDLE
==>
begin
  assert !rb_valid "replay entry left at a mode switch";
  assert chk_req[0] = ACC_NONE & chk_req[1] = ACC_NONE
    "checked access left at a mode switch";
  assert core[0].at = core[1].at "cores stopped at different instructions";
  assert !core[0].unpres & !core[1].unpres "retired store not presented";
  seq := SQ_SPLIT;
end;

-- Quiesce done: restore the oldest unverified epoch
rule "sequencer restore"
  seq = SQ_HALT & acked[0] & acked[1] & !bus_ld & (!grace | !RULE_GRACE_WAIT)
  & (io = IO_IDLE | !RULE_QUIESCE_CHK)
==>
var m : Msg;
var s : SlotId;
begin
  assert target = latch_tgt "restore target moved";
  assert slot[target].st != S_VERIFIED & slot[target].st != S_FREE
    "restore target already verified";
  assert target = bottom "restore target is not the oldest unverified epoch";
  for c : CoreId do
    if core[c].bad then
      assert slot[target].start.cnt <= core[c].bad_at
        "restore target is younger than the fault";
    endif;
  endfor;

  squash_all();

  -- drop the target and every younger epoch, reopen the target
  s := target;
  while s != top do
    s := next_slot(s);
    undefine slot[s];
    slot[s].st := S_FREE;
  endwhile;
  top := target;
  t_slot := target;
  slot[target].st := S_OPEN;
  undefine slot[target].end_cnt;
  slot[target].crc[0] := CRC_NONE;
  slot[target].crc[1] := CRC_NONE;
  slot[target].nst := 0;
  slot[target].ncmp := 0;
  slot[target].prog := false;
  rb_phase := 1;
  force_bnd := true;

  for i : StoreId do
    if st_cmp[i] != ST_NONE then
      st_cmp[i] := ST_NONE;
      undefine st_slot[i];
      undefine st_bad[i];
    endif;
  endfor;
  chk_req[0] := ACC_NONE;
  chk_req[1] := ACC_NONE;
  chk_bad[0] := false;
  chk_bad[1] := false;
  irq_at_ok := false;
  undefine irq_at;
  if io != IO_IDLE then
    io_stale := true;
  endif;

  for c : CoreId do
    undefine m;
    m.kind := M_RESTORE;
    m.core := c;
    m.point := slot[target].start;
    ctrl_send(c, m);
    send_simple(c, M_INV);
    inv_acked[c] := false;
  endfor;
  seq := SQ_RESTORE;
end;

-- The leading core resumes first and the trailing core skew cycles later.
-- The rollback ends with the trailing core's resume.
rule "sequencer resume"
  seq = SQ_RESTORE & inv_acked[0] & inv_acked[1]
  & (sb_q.n = 0 | !RULE_SQUASH_FIRST)
==>
begin
  send_simple(0, M_RESUME);
  halt_sent[0] := false;
  halt_drain[0] := false;
  acked[0] := false;
  inv_acked[0] := false;
  frozen := false;
  undefine target;
  undefine latch_tgt;
  replay_due := rb_valid;
  trail_late := true;
  seq := SQ_RUN;
end;

rule "trailing core resume"
  trail_late
==>
begin
  resume_trailing();
end;

-- Acknowledge limit expired: only a core that never answers reaches it
ruleset c : CoreId do
  rule "sequencer acknowledge timeout"
    core[c].hung
    & ((seq = SQ_HALT & !acked[c]) | (seq = SQ_MODE_HALT & halt_sent[c] & !acked[c])
       | (seq = SQ_RESTORE & !inv_acked[c]))
  ==>
  begin
    escalate();
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Environment
-- -----------------------------------------------------------------------------

rule "interrupt rises"
  !calm & ENV_IRQ & irq = IRQ_IDLE
==>
begin
  irq := IRQ_HIGH;
end;

rule "finished"
  finished()
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "no more faults than the retry limit escalate"
  fault_pair -> (faults > RETRY_LIMIT | hangs > 0 | slverrs > 0);

invariant "verified stores are written in order"
  forall i : StoreId do st_ver[i] = false -> mem_next <= i endforall;

invariant "program end writes every store once"
  program_done()
  -> (mem_next = NUM_STORES & performed[ACC_DEV] = 1 & performed[ACC_AMO] = 1);

-- From here on the environment stays quiet. The liveness check below asks
-- that every quiet state reaches the end of the run, so it cannot be met
-- through a rollback that a later event starts.
rule "environment settles"
  !calm
==>
begin
  calm := true;
end;

liveness "every run finishes"
  !calm | finished();
