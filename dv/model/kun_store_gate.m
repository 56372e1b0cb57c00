-- =============================================================================
-- kun_store_gate.m
-- Verify, commit, freeze and drain pipeline by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and rule switches
-- -----------------------------------------------------------------------------

const
  NUM_SLOTS    : 3;
  SB_DEPTH     : 3;
  STORE_THRESH : 2;
  MAX_WRITES   : 2;
  SEQ_MAX      : 7;

  -- Rules under check. Each one set false reproduces a counterexample.
  RULE_KILL_INFLIGHT : true;
  RULE_VERIFIED_BIT  : true;
  RULE_STORE_THRESH  : true;
  RULE_THRESH_STALL  : true;
  RULE_SQUASH_WAIT   : true;

type
  SlotId   : 0..NUM_SLOTS-1;
  SbIdx    : 0..SB_DEPTH-1;
  SbCnt    : 0..SB_DEPTH;
  -- store sequence numbers relative to the next store owed to AXI
  StoreSeq : 0..SEQ_MAX;
  StCnt    : 0..SB_DEPTH;

  Epoch : record
    slot : SlotId;
    wrap : boolean;
  end;

  SlotState : enum { S_FREE, S_OPEN, S_CLOSED };

  Slot : record
    st        : SlotState;
    wrap      : boolean;
    start_seq : StoreSeq;
    nst       : StCnt;
    ncmp      : StCnt;
    crc_t     : boolean;
  end;

  SbEntry : record
    seq      : StoreSeq;
    epoch    : Epoch;
    verified : boolean;
    ghost_ok : boolean;
  end;

  Bcast : record
    valid : boolean;
    epoch : Epoch;
  end;

  SeqState  : enum { SQ_RUN, SQ_HALT, SQ_ESC };

  -- Inputs of one cycle
  LeadIn    : enum { L_NONE, L_STORE, L_BOUNDARY };
  TrailIn   : enum { T_NONE, T_CRC_GOOD, T_CRC_BAD, T_COMPARE };
  BusIn     : enum { B_NONE, B_OKAY, B_SLVERR };

-- -----------------------------------------------------------------------------
-- Registers
-- -----------------------------------------------------------------------------

var
  slot      : array [SlotId] of Slot;
  bottom    : SlotId;
  top       : SlotId;

  sb        : array [SbIdx] of SbEntry;
  sb_n      : SbCnt;
  sent_n    : 0..MAX_WRITES;
  bcast_q   : Bcast;

  st_seq    : StoreSeq;
  force_q   : boolean;
  pend_q    : boolean;

  seq       : SeqState;
  target    : SlotId;
  fault_pair: boolean;
  squash_q  : boolean;
  calm      : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------

function next_slot(s : SlotId) : SlotId;
begin
  return (s + 1) % NUM_SLOTS;
end;

function next_seq(n : StoreSeq) : StoreSeq;
begin
  assert n < SEQ_MAX "store sequence range too small";
  return n + 1;
end;

-- One store went to AXI: every sequence number moves down by one
procedure seq_shift();
begin
  for i : SbIdx do
    if i >= sent_n & i < sb_n then
      assert sb[i].seq > 0 "store written out of order or twice";
      sb[i].seq := sb[i].seq - 1;
    endif;
  endfor;
  for s : SlotId do
    if slot[s].st != S_FREE then
      assert slot[s].start_seq > 0 "unverified epoch starts before a written store";
      slot[s].start_seq := slot[s].start_seq - 1;
    endif;
  endfor;
  assert st_seq > 0 "store written before it was requested";
  st_seq := st_seq - 1;
end;

function epoch_of(s : SlotId) : Epoch;
var e : Epoch;
begin
  e.slot := s;
  e.wrap := slot[s].wrap;
  return e;
end;

-- Drain and squash gate. Without the verified bit the entry's tag is looked
-- up among the live epochs, which aliases once tags wrap.
function gate_open(i : SbIdx) : boolean;
begin
  if RULE_VERIFIED_BIT then
    return sb[i].verified;
  endif;
  return !(slot[sb[i].epoch.slot].st != S_FREE
           & slot[sb[i].epoch.slot].wrap = sb[i].epoch.wrap);
end;

function any_closed_without_crc() : boolean;
begin
  return exists s : SlotId do
           slot[s].st = S_CLOSED & !slot[s].crc_t
         endexists;
end;

function any_uncompared() : boolean;
begin
  return exists s : SlotId do
           slot[s].st != S_FREE & slot[s].ncmp < slot[s].nst
         endexists;
end;

procedure sb_drop_from(k : SbCnt);
begin
  for i : SbIdx do
    if i >= k & i < sb_n then
      undefine sb[i];
    endif;
  endfor;
  sb_n := k;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------

startstate "reset"
begin
  undefine slot;
  for s : SlotId do
    slot[s].st := S_FREE;
    slot[s].wrap := false;
  endfor;
  slot[0].st := S_OPEN;
  slot[0].start_seq := 0;
  slot[0].nst := 0;
  slot[0].ncmp := 0;
  slot[0].crc_t := false;
  bottom := 0;
  top := 0;
  undefine sb;
  sb_n := 0;
  sent_n := 0;
  bcast_q.valid := false;
  undefine bcast_q.epoch;
  st_seq := 0;
  force_q := false;
  pend_q := false;
  seq := SQ_RUN;
  undefine target;
  fault_pair := false;
  squash_q := false;
  calm := false;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

ruleset lead : LeadIn; trail : TrailIn; bus : BusIn;
        mismatch : boolean; quiesced : boolean do
rule "cycle"
  -- inputs that cannot occur in this state are not offered
  (lead = L_NONE | seq = SQ_RUN | (seq = SQ_HALT & lead = L_STORE))
  & (trail = T_NONE | seq != SQ_ESC)
  & (trail != T_CRC_GOOD | any_closed_without_crc())
  & (trail != T_CRC_BAD | (any_closed_without_crc() & !calm))
  & (trail != T_COMPARE | any_uncompared())
  & (bus = B_NONE | sent_n > 0)
  & (bus != B_SLVERR | !calm)
  & (!mismatch | (seq = SQ_RUN & !calm))
  & (!quiesced | seq = SQ_HALT)
==>
var
  verify    : boolean;
  latch     : boolean;
  ver_e     : Epoch;
  b_free    : boolean;
  keep      : SbCnt;
  s         : SlotId;
  boundary  : boolean;
  store     : boolean;
  sb_n_q    : SbCnt;
  force_in  : boolean;
  next_free : boolean;
  bottom_q  : SlotId;
  old_n     : SbCnt;
begin
  sb_n_q := sb_n;
  bottom_q := bottom;
  force_in := force_q;
  next_free := slot[next_slot(top)].st = S_FREE;

  -- mismatch this cycle
  latch := seq = SQ_RUN & (mismatch | trail = T_CRC_BAD);

  -- verify stage, reading registered slot state
  verify := seq = SQ_RUN & !(RULE_KILL_INFLIGHT & latch)
            & slot[bottom].st = S_CLOSED & slot[bottom].crc_t
            & slot[bottom].ncmp = slot[bottom].nst;
  ver_e := epoch_of(bottom);

  -- drain: the next unsent entry goes to AXI when its gate is open
  if sent_n < MAX_WRITES & sent_n < sb_n then
    if gate_open(sent_n) then
      assert sb[sent_n].ghost_ok "store reached AXI before its epoch verified";
      assert sb[sent_n].seq = 0 "store written out of order or twice";
      undefine sb[sent_n].seq;
      sent_n := sent_n + 1;
      seq_shift();
    endif;
  endif;

  -- write response frees the head
  b_free := bus != B_NONE;
  if b_free then
    for i : SbIdx do
      if i + 1 < sb_n then
        sb[i] := sb[i + 1];
      endif;
    endfor;
    sb_n := sb_n - 1;
    undefine sb[sb_n];
    sent_n := sent_n - 1;
    if bus = B_SLVERR & seq != SQ_ESC then
      -- lockstep store error: escalate, drop the unverified tail
      fault_pair := true;
      seq := SQ_ESC;
      latch := false;
      verify := false;
      squash_q := true;
    endif;
  endif;

  -- escalation drops the unverified entries once no broadcast is in flight
  if squash_q & seq = SQ_ESC & !(RULE_SQUASH_WAIT & bcast_q.valid) then
    keep := 0;
    for i : SbIdx do
      if i < sb_n then
        if gate_open(i) & keep = i then
          keep := keep + 1;
        endif;
      endif;
    endfor;
    for i : SbIdx do
      if i >= keep & i < sb_n then
        assert !sb[i].ghost_ok "escalation dropped a verified store";
      endif;
    endfor;
    assert keep >= sent_n "escalation dropped a store already on AXI";
    sb_drop_from(keep);
    squash_q := false;
  endif;

  -- trailing core
  switch trail
    case T_CRC_GOOD:
      s := bottom;
      while !(slot[s].st = S_CLOSED & !slot[s].crc_t) do
        s := next_slot(s);
      endwhile;
      slot[s].crc_t := true;
    case T_COMPARE:
      s := bottom;
      while !(slot[s].st != S_FREE & slot[s].ncmp < slot[s].nst) do
        s := next_slot(s);
      endwhile;
      slot[s].ncmp := slot[s].ncmp + 1;
  else
  endswitch;

  -- commit of the verified slot
  if verify then
    for i : SbIdx do
      if i < sb_n then
        if sb[i].epoch = ver_e then
          sb[i].ghost_ok := true;
        endif;
      endif;
    endfor;
    slot[bottom].st := S_FREE;
    undefine slot[bottom].start_seq;
    undefine slot[bottom].nst;
    undefine slot[bottom].ncmp;
    undefine slot[bottom].crc_t;
    bottom := next_slot(bottom);
  endif;

  -- leading core: a store into the open epoch, then a boundary. A store
  -- waits while the threshold boundary is pending or the buffer was full at
  -- the start of the cycle.
  old_n := sb_n;
  store := seq != SQ_ESC & (lead = L_STORE | pend_q);
  if store then
    if (RULE_THRESH_STALL & force_in) | sb_n_q = SB_DEPTH then
      pend_q := true;
    else
      sb[sb_n].seq := st_seq;
      sb[sb_n].epoch := epoch_of(top);
      sb[sb_n].verified := false;
      sb[sb_n].ghost_ok := false;
      sb_n := sb_n + 1;
      slot[top].nst := slot[top].nst + 1;
      st_seq := next_seq(st_seq);
      pend_q := false;
      if RULE_STORE_THRESH & slot[top].nst >= STORE_THRESH then
        force_q := true;
      endif;
    endif;
  endif;

  -- a stalled core retires nothing, so only a forced boundary is placed
  boundary := seq = SQ_RUN & !latch & next_free
              & (force_in | (lead = L_BOUNDARY & !pend_q));
  if boundary then
    slot[top].st := S_CLOSED;
    top := next_slot(top);
    slot[top].st := S_OPEN;
    slot[top].wrap := !slot[top].wrap;
    slot[top].start_seq := st_seq;
    slot[top].nst := 0;
    slot[top].ncmp := 0;
    slot[top].crc_t := false;
    force_q := false;
  endif;

  -- sequencer
  if latch then
    seq := SQ_HALT;
    target := bottom_q;
  elsif seq = SQ_HALT & quiesced then
    assert slot[target].st != S_FREE "restore target already verified";
    assert target = bottom "restore target is not the oldest unverified epoch";

    -- squash unverified entries from the tail
    keep := 0;
    for i : SbIdx do
      if i < sb_n then
        if gate_open(i) & keep = i then
          keep := keep + 1;
        endif;
      endif;
    endfor;
    for i : SbIdx do
      if i >= keep & i < sb_n then
        assert !sb[i].ghost_ok "squash dropped a verified store";
      endif;
    endfor;
    assert keep >= sent_n "squash dropped a store already on AXI";
    sb_drop_from(keep);

    -- reopen the target, free every younger slot
    s := target;
    while s != top do
      s := next_slot(s);
      slot[s].st := S_FREE;
      undefine slot[s].start_seq;
      undefine slot[s].nst;
      undefine slot[s].ncmp;
      undefine slot[s].crc_t;
    endwhile;
    top := target;
    slot[target].st := S_OPEN;
    slot[target].nst := 0;
    slot[target].ncmp := 0;
    slot[target].crc_t := false;
    st_seq := slot[target].start_seq;
    pend_q := false;
    force_q := false;
    undefine target;
    seq := SQ_RUN;
  endif;

  -- broadcast of the previous cycle's verify sets the bits of the entries
  -- that were registered at the start of this cycle
  if bcast_q.valid then
    for i : SbIdx do
      if i < sb_n & i < old_n then
        if sb[i].epoch = bcast_q.epoch then
          sb[i].verified := true;
        endif;
      endif;
    endfor;
  endif;
  bcast_q.valid := verify;
  if verify then
    bcast_q.epoch := ver_e;
  else
    undefine bcast_q.epoch;
  endif;
end;
endruleset;

-- From here on no error is injected, so the liveness check below cannot be
-- met by a rollback that a later error starts
rule "errors stop"
  !calm
==>
begin
  calm := true;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "store buffer holds the unverified tail only"
  forall i : SbIdx do
    forall j : SbIdx do
      (i < j & j < sb_n & sb[j].ghost_ok) -> sb[i].ghost_ok
    endforall
  endforall;

invariant "no epoch fills the store buffer"
  !RULE_STORE_THRESH | slot[top].st != S_OPEN | slot[top].nst <= STORE_THRESH;

liveness "the pipeline empties"
  !calm | sb_n = 0 & (seq = SQ_ESC
              | (seq = SQ_RUN & forall s : SlotId do
                                  s = top | slot[s].st = S_FREE
                                endforall));
