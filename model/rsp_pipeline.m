-- Responder PSN pipeline and requester rewind on the QP context, cycle level

const
  QP_COUNT: 2;
  PSN_MOD: 8;
  PSN_HALF: 4;
  PSN_WINDOW: 1;
  ACK_QUEUE_DEPTH: 2;

  -- Architecture rules, 1 enables. Each can be cleared to replay its counterexample.
  RULE_RESPONDER_LOCKS: 1;
  RULE_NO_COALESCE_INTO_POP: 1;
  RULE_NAK_NOT_OVERWRITTEN: 1;

type
  qp_t: scalarset(QP_COUNT);
  psn_t: 0..PSN_MOD-1;
  owner_t: enum { FREE, RESPONDER, REWIND };
  class_t: enum { NEW_PSN, DUPLICATE_PSN, AHEAD_PSN };
  ack_kind_t: enum { NO_ACK, ACK, NAK_SEQ };

  responder_bank_t: record
    epsn: psn_t;
    nak_flag: boolean;
  end;

  request_t: record
    valid: boolean;
    qp: qp_t;
    psn: psn_t;
    missed: boolean;
    bank: responder_bank_t;
    ack_kind: ack_kind_t;
    ack_psn: psn_t;
  end;

  rewind_t: record
    valid: boolean;
    qp: qp_t;
    held: boolean;
  end;

  ack_entry_t: record
    qp: qp_t;
    kind: ack_kind_t;
    psn: psn_t;
  end;

  ack_queue_t: record
    count: 0..ACK_QUEUE_DEPTH;
    entry: array [0..ACK_QUEUE_DEPTH-1] of ack_entry_t;
  end;

var
  -- context lines, one per QP; the rewind writes another bank, so only its
  -- lock matters here
  ctx_responder: array [qp_t] of responder_bank_t;
  ctx_lock: array [qp_t] of owner_t;

  -- responder stages: lock, read issue, classify, write
  rsp_lock: request_t;
  rsp_read: request_t;
  rsp_classify: request_t;
  rsp_write: request_t;

  -- rewind stages: lock, then read, host wait and write while holding
  rew_lock: rewind_t;
  rew_hold: rewind_t;

  ack_queue: ack_queue_t;

  -- In-order reference and link observer. Every PSN of a QP is counted
  -- from the coverage of the last ACK or NAK it sent, so the state space
  -- holds each PSN pattern once instead of once per rotation.
  ref_responder: array [qp_t] of responder_bank_t;
  owed_coverage: array [qp_t] of psn_t;
  owed_lost: array [qp_t] of boolean;
  owed_naks: array [qp_t] of 0..3;

function psn_distance(a: psn_t; b: psn_t): 0..PSN_MOD;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

-- next PSN an ACK or NAK leaves unacknowledged
function coverage(kind: ack_kind_t; p: psn_t): psn_t;
begin
  if kind = ACK then return (p + 1) % PSN_MOD; else return p; end;
end;

procedure clear_request(var r: request_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_rewind(var r: rewind_t);
begin
  undefine r;
  r.valid := false;
end;

function holds_line(q: qp_t): 0..8;
var n: 0..8;
begin
  n := 0;
  if RULE_RESPONDER_LOCKS = 1 then
    if rsp_read.valid then if rsp_read.qp = q then n := n + 1; end; end;
    if rsp_classify.valid then if rsp_classify.qp = q then n := n + 1; end; end;
    if rsp_write.valid then if rsp_write.qp = q then n := n + 1; end; end;
  end;
  if rew_hold.valid then if rew_hold.qp = q then n := n + 1; end; end;
  return n;
end;

function responder_idle(): boolean;
begin
  return !rsp_lock.valid & !rsp_read.valid & !rsp_classify.valid & !rsp_write.valid;
end;

function rewind_idle(): boolean;
begin
  return !rew_lock.valid & !rew_hold.valid;
end;

-- ACK queue, a small flop array searched by QPN
procedure queue_ack(q: qp_t; kind: ack_kind_t; p: psn_t; popping: boolean);
var newest: 0..ACK_QUEUE_DEPTH;
begin
  newest := ACK_QUEUE_DEPTH;
  for i := 0 to ACK_QUEUE_DEPTH - 1 do
    if i < ack_queue.count then
      if ack_queue.entry[i].qp = q then newest := i; end;
    end;
  end;

  if newest != ACK_QUEUE_DEPTH & kind = ACK
     & (ack_queue.entry[newest].kind = ACK | RULE_NAK_NOT_OVERWRITTEN = 0)
     & !(popping & newest = 0 & RULE_NO_COALESCE_INTO_POP = 1) then
    -- coalesce into the QP's newest entry
    ack_queue.entry[newest].kind := ACK;
    ack_queue.entry[newest].psn := p;
  elsif ack_queue.count < ACK_QUEUE_DEPTH then
    ack_queue.entry[ack_queue.count].qp := q;
    ack_queue.entry[ack_queue.count].kind := kind;
    ack_queue.entry[ack_queue.count].psn := p;
    ack_queue.count := ack_queue.count + 1;
  else
    -- queue full, dropped as if lost
    owed_lost[q] := true;
    if kind = NAK_SEQ then owed_naks[q] := owed_naks[q] - 1; end;
  end;
end;

procedure shift_request(var r: request_t; q: qp_t; d: psn_t);
begin
  if r.valid then
    if r.qp = q then
      r.psn := (r.psn + PSN_MOD - d) % PSN_MOD;
      if !isundefined(r.bank.epsn) then
        r.bank.epsn := (r.bank.epsn + PSN_MOD - d) % PSN_MOD;
      end;
      if !isundefined(r.ack_psn) then
        r.ack_psn := (r.ack_psn + PSN_MOD - d) % PSN_MOD;
      end;
    end;
  end;
end;

procedure shift_qp(q: qp_t; d: psn_t);
begin
  ctx_responder[q].epsn := (ctx_responder[q].epsn + PSN_MOD - d) % PSN_MOD;
  ref_responder[q].epsn := (ref_responder[q].epsn + PSN_MOD - d) % PSN_MOD;
  owed_coverage[q] := (owed_coverage[q] + PSN_MOD - d) % PSN_MOD;
  shift_request(rsp_lock, q, d);
  shift_request(rsp_read, q, d);
  shift_request(rsp_classify, q, d);
  shift_request(rsp_write, q, d);
  for i := 0 to ACK_QUEUE_DEPTH - 1 do
    if i < ack_queue.count then
      if ack_queue.entry[i].qp = q then
        ack_queue.entry[i].psn := (ack_queue.entry[i].psn + PSN_MOD - d) % PSN_MOD;
      end;
    end;
  end;
end;

procedure pop_ack(head: ack_entry_t);
var sent: psn_t;
begin
  for i := 0 to ACK_QUEUE_DEPTH - 2 do
    if i + 1 < ack_queue.count then ack_queue.entry[i] := ack_queue.entry[i + 1]; end;
  end;
  ack_queue.count := ack_queue.count - 1;
  undefine ack_queue.entry[ack_queue.count];

  -- ACKs and NAKs of one QP leave in PSN order
  sent := coverage(head.kind, head.psn);
  assert sent < PSN_HALF "ACK or NAK left behind one already sent";
  if head.kind = NAK_SEQ then owed_naks[head.qp] := owed_naks[head.qp] - 1; end;
  if sent = owed_coverage[head.qp] then owed_lost[head.qp] := false; end;
  shift_qp(head.qp, sent);
end;

-- One clock edge for both pipelines. The lock table is sampled before any
-- stage moves, so a line freed this cycle is granted next cycle.
procedure clock(miss: boolean; host_busy: boolean; pop: boolean; rewind_wins: boolean);
var
  lock_start: array [qp_t] of owner_t;
  bank_written: boolean;
  grant_responder: boolean;
  grant_rewind: boolean;
  ahead: 0..PSN_MOD;
  q: qp_t;
  p: psn_t;
  bank: responder_bank_t;
  popped: ack_entry_t;
begin
  lock_start := ctx_lock;
  bank_written := rsp_write.valid;

  -- the builder latches the queue head now and frees it at the end of the cycle
  if pop then popped := ack_queue.entry[0]; end;

  -- responder write stage: write back, queue the ACK, unlock
  if rsp_write.valid then
    q := rsp_write.qp;
    ctx_responder[q] := rsp_write.bank;
    if rsp_write.ack_kind != NO_ACK then
      queue_ack(q, rsp_write.ack_kind, rsp_write.ack_psn, pop);
    end;
    if RULE_RESPONDER_LOCKS = 1 then
      assert ctx_lock[q] = RESPONDER "responder unlocks a line it does not hold";
      ctx_lock[q] := FREE;
    end;
    clear_request(rsp_write);
  end;
  if pop then pop_ack(popped); end;

  -- classify stage: the read data arrives and is compared
  if rsp_classify.valid then
    bank := rsp_classify.bank;
    rsp_write := rsp_classify;
    rsp_write.ack_kind := NO_ACK;
    p := rsp_classify.psn;
    ahead := psn_distance(p, bank.epsn);
    if ahead = 0 then
      rsp_write.bank.epsn := (p + 1) % PSN_MOD;
      rsp_write.bank.nak_flag := false;
      rsp_write.ack_kind := ACK;
      rsp_write.ack_psn := p;
    elsif ahead < PSN_HALF then
      if !bank.nak_flag then
        rsp_write.bank.nak_flag := true;
        rsp_write.ack_kind := NAK_SEQ;
        rsp_write.ack_psn := bank.epsn;
      end;
    else
      rsp_write.ack_kind := ACK;
      rsp_write.ack_psn := (bank.epsn + PSN_MOD - 1) % PSN_MOD;
    end;
    clear_request(rsp_classify);
  end;

  -- read stage: the bank has one port, so a write this cycle holds the
  -- read, and a miss holds it for the host
  if rsp_read.valid & !miss & !bank_written then
    rsp_classify := rsp_read;
    rsp_classify.bank := ctx_responder[rsp_read.qp];
    clear_request(rsp_read);
  elsif rsp_read.valid & miss then
    rsp_read.missed := true;
  end;

  -- rewind: read at the grant, then write back and unlock, or wait one
  -- cycle for the host
  if rew_hold.valid & !host_busy then
    q := rew_hold.qp;
    assert ctx_lock[q] = REWIND "rewind unlocks a line it does not hold";
    ctx_lock[q] := FREE;
    clear_rewind(rew_hold);
  elsif rew_hold.valid then
    rew_hold.held := true;
  end;

  -- lock grants; either client may win a contended line, which covers the
  -- round robin and every other arbitration order
  grant_responder := rsp_lock.valid & !rsp_read.valid;
  if grant_responder & RULE_RESPONDER_LOCKS = 1 then
    grant_responder := lock_start[rsp_lock.qp] = FREE;
  end;
  grant_rewind := rew_lock.valid & !rew_hold.valid;
  if grant_rewind then
    grant_rewind := lock_start[rew_lock.qp] = FREE;
  end;
  if grant_responder & grant_rewind & RULE_RESPONDER_LOCKS = 1 then
    if rsp_lock.qp = rew_lock.qp then
      if rewind_wins then
        grant_responder := false;
      else
        grant_rewind := false;
      end;
    end;
  end;

  if grant_responder then
    if RULE_RESPONDER_LOCKS = 1 then ctx_lock[rsp_lock.qp] := RESPONDER; end;
    rsp_read := rsp_lock;
    clear_request(rsp_lock);
  end;

  if grant_rewind then
    q := rew_lock.qp;
    ctx_lock[q] := REWIND;
    rew_hold := rew_lock;
    clear_rewind(rew_lock);
  end;
end;

-- A request enters the lock stage; the in-order reference takes it at once.
procedure request_arrives(q: qp_t; kind: class_t);
var p: psn_t;
begin
  rsp_lock.valid := true;
  rsp_lock.qp := q;
  rsp_lock.missed := false;
  switch kind
  case NEW_PSN:
    p := ref_responder[q].epsn;
    ref_responder[q].epsn := (p + 1) % PSN_MOD;
    ref_responder[q].nak_flag := false;
    owed_coverage[q] := coverage(ACK, p);
    owed_lost[q] := false;
  case DUPLICATE_PSN:
    p := (ref_responder[q].epsn + PSN_MOD - 1) % PSN_MOD;
    owed_coverage[q] := coverage(ACK, p);
    owed_lost[q] := false;
  case AHEAD_PSN:
    p := (ref_responder[q].epsn + 1) % PSN_MOD;
    if !ref_responder[q].nak_flag then
      ref_responder[q].nak_flag := true;
      owed_coverage[q] := coverage(NAK_SEQ, ref_responder[q].epsn);
      owed_lost[q] := false;
      owed_naks[q] := owed_naks[q] + 1;
    end;
  end;
  rsp_lock.psn := p;
end;

procedure rewind_arrives(q: qp_t);
begin
  rew_lock.valid := true;
  rew_lock.qp := q;
  rew_lock.held := false;
end;

startstate "idle"
begin
  for q: qp_t do
    ctx_responder[q].epsn := 0;
    ctx_responder[q].nak_flag := false;
    ctx_lock[q] := FREE;
    ref_responder[q] := ctx_responder[q];
    owed_coverage[q] := 0;
    owed_lost[q] := false;
    owed_naks[q] := 0;
  end;
  clear_request(rsp_lock);
  clear_request(rsp_read);
  clear_request(rsp_classify);
  clear_request(rsp_write);
  clear_rewind(rew_lock);
  clear_rewind(rew_hold);
  ack_queue.count := 0;
  undefine ack_queue.entry;
end;

-- Each clock rule picks this cycle's inputs: a context miss in the read
-- stage, the host holding the rewind, the builder popping the ACK queue,
-- and optionally a request and a rewind arriving. The requester's window
-- keeps a QP's new requests within PSN_WINDOW of the last ACK it was sent.

ruleset miss: boolean; host_busy: boolean; pop: boolean; rewind_wins: boolean do

  rule "clock"
    (pop -> ack_queue.count > 0)
    & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
    & (miss -> rsp_read.valid & !rsp_read.missed)
    & (host_busy -> rew_hold.valid & !rew_hold.held)
  ==>
  begin
    clock(miss, host_busy, pop, rewind_wins);
  end;

  ruleset q: qp_t; kind: class_t do
    rule "clock, request arrives"
      (pop -> ack_queue.count > 0)
      & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
    & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
      & (miss -> rsp_read.valid & !rsp_read.missed)
      & (host_busy -> rew_hold.valid & !rew_hold.held)
      & !rsp_lock.valid
      & (kind = NEW_PSN -> ref_responder[q].epsn < PSN_WINDOW)
    ==>
    begin
      clock(miss, host_busy, pop, rewind_wins);
      request_arrives(q, kind);
    end;
  end;

  ruleset r: qp_t do
    rule "clock, rewind arrives"
      (pop -> ack_queue.count > 0)
      & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
    & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
      & (miss -> rsp_read.valid & !rsp_read.missed)
      & (host_busy -> rew_hold.valid & !rew_hold.held)
      & !rew_lock.valid
    ==>
    begin
      clock(miss, host_busy, pop, rewind_wins);
      rewind_arrives(r);
    end;
  end;

  ruleset q: qp_t; kind: class_t; r: qp_t do
    rule "clock, request and rewind arrive"
      (pop -> ack_queue.count > 0)
      & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
    & (rewind_wins -> rsp_lock.valid & rew_lock.valid)
      & (miss -> rsp_read.valid & !rsp_read.missed)
      & (host_busy -> rew_hold.valid & !rew_hold.held)
      & !rsp_lock.valid & !rew_lock.valid
      & (kind = NEW_PSN -> ref_responder[q].epsn < PSN_WINDOW)
    ==>
    begin
      clock(miss, host_busy, pop, rewind_wins);
      request_arrives(q, kind);
      rewind_arrives(r);
    end;
  end;
end;

-- Properties

invariant "one lock holder per line"
  forall q: qp_t do holds_line(q) <= 1 end;

invariant "a held line is locked by its holder"
  forall q: qp_t do
    (holds_line(q) = 1 -> ctx_lock[q] != FREE) & (ctx_lock[q] != FREE -> holds_line(q) = 1)
  end;

invariant "no lost update of the expected PSN or NAK state"
  responder_idle() -> forall q: qp_t do ctx_responder[q] = ref_responder[q] end;

-- Once the pipeline and the queue are empty, the newest ACK or NAK of
-- every QP has reached the link unless the full queue dropped it.
invariant "no ACK or NAK lost"
  (responder_idle() & ack_queue.count = 0)
  -> forall q: qp_t do owed_lost[q] | owed_coverage[q] = 0 end;

invariant "no NAK overwritten"
  (responder_idle() & ack_queue.count = 0) -> forall q: qp_t do owed_naks[q] = 0 end;

cover "same QP back to back"
  rsp_lock.valid & rsp_read.valid & rsp_lock.qp = rsp_read.qp;

cover "read held by a write"
  rsp_read.valid & rsp_write.valid;

cover "rewind and responder want one line"
  rsp_lock.valid & rew_lock.valid & rsp_lock.qp = rew_lock.qp & ctx_lock[rsp_lock.qp] = FREE;

cover "ACK coalesced"
  ack_queue.count = 1 & rsp_write.valid & rsp_write.ack_kind = ACK & ack_queue.entry[0].qp = rsp_write.qp
  & ack_queue.entry[0].kind = ACK;

liveness "pipelines drain"
  responder_idle() & rewind_idle() & ack_queue.count = 0;
