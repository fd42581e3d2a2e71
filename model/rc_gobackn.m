-- RC go-back-N between one requester and one responder, message level

const
  PSN_MOD: 8;
  PSN_HALF: 4;
  WQE_COUNT: 5;
  START_PSN: 6;
  PSN_WINDOW: 3;
  RETRY_LIMIT: 2;
  RNR_RETRY: 7;
  CHANNEL_DEPTH: 3;
  DROP_BUDGET: 2;
  DUPLICATE_BUDGET: 1;
  EARLY_TIMEOUT_BUDGET: 1;
  ACK_QUEUE_DEPTH: 2;
  RESPONSE_DEPTH: 4;
  SEND_COUNT: 2;

  -- Architecture rules, 1 enables. Each can be cleared to replay its counterexample.
  RULE_OWED_ACK: 1;
  RULE_RNR_SETS_FLAG: 1;
  RULE_IGNORE_SEQ_NAK_AT_RNR: 1;
  RULE_NAK_NOT_OVERWRITTEN: 1;
  RULE_REPLAY_PENDING_DROP: 1;
  RULE_IMPLICIT_NAK_ONCE: 1;
  RULE_REPEATED_NAK_IN_REWIND: 1;

type
  psn_t: 0..PSN_MOD-1;
  distance_t: 0..PSN_MOD;
  wqe_index_t: 0..WQE_COUNT-1;
  wqe_count_t: 0..WQE_COUNT;
  offset_t: 0..1;
  packets_t: 0..2;
  value_t: 0..2;
  retry_t: 0..RETRY_LIMIT;
  rnr_count_t: 0..7;
  budget_t: 0..8;
  credit_t: 0..4;
  wqe_kind_t: enum { SEND_OP, WRITE_OP, READ_OP, ATOMIC_OP };
  response_kind_t: enum { ACK, NAK_SEQ, NAK_RNR, READ_RESPONSE, ATOMIC_ACK };
  replay_state_t: enum { REPLAY_NONE, REPLAY_PENDING, REPLAY_DONE };

  request_packet_t: record
    wqe: wqe_index_t;
    offset: offset_t;
  end;

  response_packet_t: record
    kind: response_kind_t;
    psn: psn_t;
    value: value_t;
  end;

  request_channel_t: record
    count: 0..CHANNEL_DEPTH;
    entry: array [0..CHANNEL_DEPTH-1] of request_packet_t;
  end;

  response_channel_t: record
    count: 0..CHANNEL_DEPTH;
    entry: array [0..CHANNEL_DEPTH-1] of response_packet_t;
  end;

  ack_entry_t: record
    kind: response_kind_t;
    psn: psn_t;
  end;

  ack_queue_t: record
    count: 0..ACK_QUEUE_DEPTH;
    entry: array [0..ACK_QUEUE_DEPTH-1] of ack_entry_t;
  end;

  owed_t: record
    valid: boolean;
    kind: response_kind_t;
    psn: psn_t;
  end;

  response_job_t: record
    wqe: wqe_index_t;
    psn: psn_t;
    left: packets_t;
    replay: boolean;
  end;

  response_queue_t: record
    count: 0..RESPONSE_DEPTH;
    entry: array [0..RESPONSE_DEPTH-1] of response_job_t;
  end;

var
  -- requester
  req_retire: wqe_count_t;
  req_send: wqe_count_t;
  req_send_offset: offset_t;
  req_high: wqe_count_t;
  req_received: array [wqe_index_t] of packets_t;
  req_gap: boolean;
  req_retry: retry_t;
  req_rnr_wait: boolean;
  req_rnr_psn: psn_t;
  req_rnr_count: rnr_count_t;
  req_error: boolean;
  req_atomic_value: value_t;
  req_completed: wqe_count_t;

  -- responder
  rsp_epsn: psn_t;
  rsp_nak_flag: boolean;
  rsp_rq_posted: 0..SEND_COUNT;
  rsp_rq_used: 0..SEND_COUNT;
  rsp_done: wqe_count_t;
  rsp_ack_queue: ack_queue_t;
  rsp_owed: owed_t;
  rsp_jobs: response_queue_t;
  rsp_replay: replay_state_t;
  rsp_replay_value: value_t;
  rsp_memory: value_t;
  rsp_executions: value_t;

  -- link
  link_request: request_channel_t;
  link_response: response_channel_t;
  drops_left: budget_t;
  duplicates_left: budget_t;
  early_timeouts_left: budget_t;

  -- faults not yet paid for by a transport retry, and losses not yet paid
  -- for by a timeout
  ghost_credit: credit_t;
  ghost_losses: credit_t;
  ghost_rnr_flag: boolean;

-- Workload

function wqe_kind(k: wqe_index_t): wqe_kind_t;
begin
  switch k
  case 0: return SEND_OP;
  case 1: return READ_OP;
  case 2: return WRITE_OP;
  case 3: return ATOMIC_OP;
  else return SEND_OP;
  end;
end;

function wqe_packets(k: wqe_index_t): packets_t;
begin
  if wqe_kind(k) = READ_OP then return 2; else return 1; end;
end;

function psn_add(p: psn_t; d: distance_t): psn_t;
begin
  return (p + d) % PSN_MOD;
end;

-- forward distance from b to a
function psn_distance(a: psn_t; b: psn_t): distance_t;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

function first_psn(k: wqe_count_t): psn_t;
var p: psn_t;
begin
  p := START_PSN;
  for i := 0 to WQE_COUNT - 1 do
    if i < k then p := psn_add(p, wqe_packets(i)); end;
  end;
  return p;
end;

function last_psn(k: wqe_index_t): psn_t;
begin
  return psn_add(first_psn(k), wqe_packets(k) - 1);
end;

function answers_needed(k: wqe_index_t): packets_t;
begin
  switch wqe_kind(k)
  case READ_OP: return 2;
  case ATOMIC_OP: return 1;
  else return 0;
  end;
end;

function in_flight(): boolean;
begin
  return link_request.count > 0 | link_response.count > 0 | rsp_ack_queue.count > 0
       | rsp_jobs.count > 0 | rsp_owed.valid;
end;

-- Requester

procedure note_fault();
begin
  if ghost_credit < 4 then ghost_credit := ghost_credit + 1; end;
end;

procedure note_loss();
begin
  note_fault();
  if ghost_losses < 4 then ghost_losses := ghost_losses + 1; end;
end;

procedure charge_retry();
begin
  assert ghost_credit > 0 "transport retry charged without a loss, duplicate or early timeout";
  ghost_credit := ghost_credit - 1;
end;

procedure complete(k: wqe_index_t; success: boolean);
begin
  assert k = req_completed "WQE completed out of send-queue order or twice";
  if success then
    switch wqe_kind(k)
    case SEND_OP, WRITE_OP:
      assert rsp_done > k "WQE completed before its message was delivered";
    case READ_OP:
      assert req_received[k] = 2 "READ completed without all of its response";
    case ATOMIC_OP:
      assert req_received[k] = 1 & req_atomic_value = 0 & rsp_executions = 1
        "atomic completed with a value other than the original";
    end;
  end;
  req_completed := req_completed + 1;
end;

procedure enter_error();
begin
  req_error := true;
  while req_retire < WQE_COUNT do
    complete(req_retire, false);
    req_retire := req_retire + 1;
  end;
  req_rnr_wait := false;
  undefine req_rnr_psn;
  req_gap := false;
end;

-- A rewind to an unanswered READ or atomic holds off further implicit NAKs
-- until the response at the rewound PSN arrives. Responses and ACKs already
-- on the link would otherwise charge a second retry for the same loss.
procedure rewind_to(k: wqe_index_t);
begin
  req_send := k;
  if wqe_kind(k) = READ_OP then
    req_send_offset := req_received[k];
  else
    req_send_offset := 0;
  end;
  req_gap := RULE_IMPLICIT_NAK_ONCE = 1 & req_received[k] < answers_needed(k);
end;

procedure retry_from_retire();
begin
  charge_retry();
  if req_retry = RETRY_LIMIT then
    cover "retry count exhausted" true;
    enter_error();
  else
    req_retry := req_retry + 1;
    rewind_to(req_retire);
  end;
end;

procedure progress_made();
begin
  req_retry := 0;
  req_rnr_count := 0;
  if req_send < req_retire then
    cover "ACK beyond the rewind point" true;
    req_send := req_retire;
    req_send_offset := 0;
  end;
  if req_rnr_wait & req_retire < WQE_COUNT then
    if req_rnr_psn != first_psn(req_retire) then
      req_rnr_wait := false;
      undefine req_rnr_psn;
    end;
  end;
  if req_retire = WQE_COUNT then
    req_rnr_wait := false;
    undefine req_rnr_psn;
  end;
end;

-- Retire WQEs whose PSNs all lie before covered (an offset from the oldest
-- unretired PSN). A READ or atomic that the range reaches without its
-- answer is an implicit NAK; returns true when one was taken.
procedure retire_covered(covered: distance_t; var implicit_nak: boolean);
var base: psn_t;
    stop: boolean;
    retired: boolean;
    k: wqe_index_t;
begin
  implicit_nak := false;
  base := first_psn(req_retire);
  stop := false;
  retired := false;
  while !stop & req_retire < req_high do
    k := req_retire;
    if psn_distance(first_psn(k), base) >= covered then
      stop := true;
    elsif req_received[k] < answers_needed(k) then
      -- covered past an unanswered READ or atomic
      if psn_distance(psn_add(first_psn(k), req_received[k]), base) < covered then
        if !(RULE_IMPLICIT_NAK_ONCE = 1 & req_gap) then
          implicit_nak := true;
          cover "implicit NAK from a response beyond an unanswered READ or atomic" true;
        end;
      end;
      stop := true;
    elsif psn_distance(last_psn(k), base) < covered then
      complete(k, true);
      req_retire := req_retire + 1;
      retired := true;
    else
      stop := true;
    end;
  end;
  if retired then progress_made(); end;
  if implicit_nak then
    retry_from_retire();
  end;
end;

-- Offset of a response PSN from the oldest unretired PSN, checked against
-- what was sent. Returns PSN_MOD for a stale PSN.
function covered_offset(p: psn_t; inclusive: boolean): distance_t;
var base: psn_t;
    sent: distance_t;
    offset: distance_t;
begin
  if req_retire = req_high then
    base := first_psn(req_retire);
    sent := 0;
  else
    base := first_psn(req_retire);
    sent := psn_distance(last_psn(req_high - 1), base) + 1;
  end;
  offset := psn_distance(p, base);
  if offset != 0 & PSN_MOD - offset <= PSN_HALF then
    return PSN_MOD;
  end;
  if inclusive then offset := offset + 1; end;
  if offset > sent then
    error "response PSN beyond anything sent";
  end;
  return offset;
end;

procedure requester_ack(p: psn_t);
var covered: distance_t;
    implicit_nak: boolean;
begin
  covered := covered_offset(p, true);
  if covered != PSN_MOD then
    retire_covered(covered, implicit_nak);
  end;
end;

procedure requester_nak(kind: response_kind_t; p: psn_t);
var covered: distance_t;
    implicit_nak: boolean;
begin
  covered := covered_offset(p, false);
  if covered != PSN_MOD then
    retire_covered(covered, implicit_nak);
    if implicit_nak | req_error then
      -- the rewind already taken covers this NAK
    elsif req_retire < req_high & first_psn(req_retire) != p then
      -- an unanswered READ or atomic before the NAK PSN is being retried
      assert req_received[req_retire] < answers_needed(req_retire) & req_gap
        "NAK PSN is not the next unacknowledged request";
    else
      assert req_retire < req_high "NAK PSN beyond the requests sent";
      if kind = NAK_RNR then
        if RNR_RETRY != 7 then
          if req_rnr_count = RNR_RETRY then
            enter_error();
          else
            req_rnr_count := req_rnr_count + 1;
          end;
        end;
        if !req_error then
          cover "RNR wait armed" true;
          req_rnr_wait := true;
          req_rnr_psn := p;
          rewind_to(req_retire);
        end;
      elsif RULE_IGNORE_SEQ_NAK_AT_RNR = 1 & req_rnr_wait & req_rnr_psn = p then
        -- the RNR wait already holds this PSN
      elsif RULE_REPEATED_NAK_IN_REWIND = 1 & kind = NAK_SEQ & req_send < req_high then
        -- the retransmission in progress resends this PSN already
        cover "sequence-error NAK repeated during its retransmission" true;
      else
        retry_from_retire();
      end;
    end;
  end;
end;

procedure requester_read_response(p: psn_t);
var covered: distance_t;
    implicit_nak: boolean;
    k: wqe_index_t;
    found: boolean;
    expected: psn_t;
begin
  covered := covered_offset(p, true);
  if covered != PSN_MOD then
    found := false;
    for i := 0 to WQE_COUNT - 1 do
      if i >= req_retire & i < req_high & wqe_kind(i) = READ_OP then
        if psn_distance(p, first_psn(i)) < 2 then
          k := i;
          found := true;
        end;
      end;
    end;
    assert found "READ response at a PSN that is no READ";
    expected := psn_add(first_psn(k), req_received[k]);
    if req_received[k] = 2 | psn_distance(p, first_psn(k)) < req_received[k] then
      -- repeated response
    elsif p = expected then
      req_received[k] := req_received[k] + 1;
      req_gap := false;
      -- earlier requests are acknowledged, and the READ once complete
      if req_received[k] = 2 then
        retire_covered(covered, implicit_nak);
      else
        retire_covered(psn_distance(first_psn(k), first_psn(req_retire)), implicit_nak);
      end;
    else
      -- skipped response
      retire_covered(psn_distance(first_psn(k), first_psn(req_retire)), implicit_nak);
      if !implicit_nak & !req_error & !req_gap then
        cover "implicit NAK from a skipped READ response" true;
        retry_from_retire();
      end;
    end;
  end;
end;

procedure requester_atomic_ack(p: psn_t; v: value_t);
var covered: distance_t;
    implicit_nak: boolean;
    k: wqe_index_t;
    found: boolean;
begin
  covered := covered_offset(p, true);
  if covered != PSN_MOD then
    found := false;
    for i := 0 to WQE_COUNT - 1 do
      if i >= req_retire & i < req_high & wqe_kind(i) = ATOMIC_OP & first_psn(i) = p then
        k := i;
        found := true;
      end;
    end;
    assert found "atomic ACK at a PSN that is no atomic";
    if req_received[k] = 0 then
      req_received[k] := 1;
      req_atomic_value := v;
    end;
    retire_covered(covered, implicit_nak);
  end;
end;

-- Responder

procedure queue_ack(kind: response_kind_t; p: psn_t);
var tail: 0..ACK_QUEUE_DEPTH-1;
begin
  if rsp_ack_queue.count > 0 then
    tail := rsp_ack_queue.count - 1;
  end;
  if kind = ACK & rsp_ack_queue.count > 0 & rsp_ack_queue.entry[tail].kind = ACK then
    cover "ACK coalesced in the queue" true;
    rsp_ack_queue.entry[tail].psn := p;
  elsif kind = ACK & rsp_ack_queue.count > 0 & RULE_NAK_NOT_OVERWRITTEN = 0 then
    rsp_ack_queue.entry[tail].kind := ACK;
    rsp_ack_queue.entry[tail].psn := p;
  elsif rsp_ack_queue.count < ACK_QUEUE_DEPTH then
    rsp_ack_queue.entry[rsp_ack_queue.count].kind := kind;
    rsp_ack_queue.entry[rsp_ack_queue.count].psn := p;
    rsp_ack_queue.count := rsp_ack_queue.count + 1;
  else
    -- queue full, dropped as if lost
    note_loss();
  end;
end;

procedure respond(kind: response_kind_t; p: psn_t);
begin
  cover "ACK owed behind a pending response" rsp_jobs.count > 0;
  if rsp_jobs.count > 0 & RULE_OWED_ACK = 1 then
    if !rsp_owed.valid | kind != ACK | rsp_owed.kind = ACK | RULE_NAK_NOT_OVERWRITTEN = 0 then
      rsp_owed.valid := true;
      rsp_owed.kind := kind;
      rsp_owed.psn := p;
    end;
  else
    queue_ack(kind, p);
  end;
end;

procedure push_job(k: wqe_index_t; p: psn_t; left: packets_t; replay: boolean);
begin
  assert rsp_jobs.count < RESPONSE_DEPTH "response queue of the model overflowed";
  rsp_jobs.entry[rsp_jobs.count].wqe := k;
  rsp_jobs.entry[rsp_jobs.count].psn := p;
  rsp_jobs.entry[rsp_jobs.count].left := left;
  rsp_jobs.entry[rsp_jobs.count].replay := replay;
  rsp_jobs.count := rsp_jobs.count + 1;
end;

procedure remove_job(j: 0..RESPONSE_DEPTH-1);
begin
  for i := 0 to RESPONSE_DEPTH - 2 do
    if i >= j & i + 1 < rsp_jobs.count then
      rsp_jobs.entry[i] := rsp_jobs.entry[i + 1];
    end;
  end;
  rsp_jobs.count := rsp_jobs.count - 1;
  undefine rsp_jobs.entry[rsp_jobs.count];
end;

procedure deliver(k: wqe_index_t);
begin
  assert rsp_done = k "request executed out of order or twice";
  rsp_done := rsp_done + 1;
end;

procedure responder_request(packet: request_packet_t);
var p: psn_t;
    ahead: distance_t;
    k: wqe_index_t;
    cut: 0..RESPONSE_DEPTH;
    job_offset: distance_t;
begin
  k := packet.wqe;
  p := psn_add(first_psn(k), packet.offset);
  ahead := psn_distance(p, rsp_epsn);

  if ahead = 0 then
    -- new request
    rsp_nak_flag := false;
    ghost_rnr_flag := false;
    switch wqe_kind(k)
    case SEND_OP:
      if rsp_rq_used = rsp_rq_posted then
        if RULE_RNR_SETS_FLAG = 1 then rsp_nak_flag := true; end;
        ghost_rnr_flag := true;
        respond(NAK_RNR, p);
      else
        rsp_rq_used := rsp_rq_used + 1;
        deliver(k);
        rsp_epsn := psn_add(rsp_epsn, 1);
        respond(ACK, p);
      end;
    case WRITE_OP:
      deliver(k);
      rsp_epsn := psn_add(rsp_epsn, 1);
      respond(ACK, p);
    case READ_OP:
      assert packet.offset = 0 "READ restart at a PSN the responder never passed";
      deliver(k);
      rsp_epsn := psn_add(rsp_epsn, 2);
      push_job(k, p, 2, false);
    case ATOMIC_OP:
      deliver(k);
      rsp_replay := REPLAY_PENDING;
      rsp_epsn := psn_add(rsp_epsn, 1);
      push_job(k, p, 1, false);
    end;

  elsif ahead < PSN_HALF then
    -- out of sequence
    cover "out-of-sequence request held off by an RNR NAK" rsp_nak_flag & ghost_rnr_flag;
    if !rsp_nak_flag then
      rsp_nak_flag := true;
      respond(NAK_SEQ, rsp_epsn);
    end;

  else
    -- duplicate, up to PSN_HALF behind
    switch wqe_kind(k)
    case SEND_OP, WRITE_OP:
      respond(ACK, psn_add(rsp_epsn, PSN_MOD - 1));
    case READ_OP:
      -- an earlier response of the same READ is cut short at this PSN
      cut := RESPONSE_DEPTH;
      for j := 0 to RESPONSE_DEPTH - 1 do
        if j < rsp_jobs.count then
          if rsp_jobs.entry[j].wqe = k then cut := j; end;
        end;
      end;
      if cut != RESPONSE_DEPTH then
        job_offset := psn_distance(rsp_jobs.entry[cut].psn, first_psn(k));
        cover "duplicate READ cuts an earlier response short" true;
        if packet.offset <= job_offset then
          remove_job(cut);
        else
          rsp_jobs.entry[cut].left := packet.offset - job_offset;
        end;
      end;
      push_job(k, p, 2 - packet.offset, false);
    case ATOMIC_OP:
      cover "duplicate atomic while the original is pending" rsp_replay = REPLAY_PENDING;
      if rsp_replay = REPLAY_DONE then
        cover "duplicate atomic answered from the replay cache" true;
        push_job(k, p, 1, true);
      elsif RULE_REPLAY_PENDING_DROP = 0 then
        push_job(k, p, 1, false);
      end;
    end;
  end;
end;

-- Start

startstate "idle queue pair"
begin
  req_retire := 0;
  req_send := 0;
  req_send_offset := 0;
  req_high := 0;
  for i := 0 to WQE_COUNT - 1 do req_received[i] := 0; end;
  req_gap := false;
  req_retry := 0;
  req_rnr_wait := false;
  undefine req_rnr_psn;
  req_rnr_count := 0;
  req_error := false;
  undefine req_atomic_value;
  req_completed := 0;

  rsp_epsn := START_PSN;
  rsp_nak_flag := false;
  rsp_rq_posted := 0;
  rsp_rq_used := 0;
  rsp_done := 0;
  rsp_ack_queue.count := 0;
  undefine rsp_ack_queue.entry;
  rsp_owed.valid := false;
  undefine rsp_owed.kind;
  undefine rsp_owed.psn;
  rsp_jobs.count := 0;
  undefine rsp_jobs.entry;
  rsp_replay := REPLAY_NONE;
  undefine rsp_replay_value;
  rsp_memory := 0;
  rsp_executions := 0;

  link_request.count := 0;
  undefine link_request.entry;
  link_response.count := 0;
  undefine link_response.entry;
  drops_left := DROP_BUDGET;
  duplicates_left := DUPLICATE_BUDGET;
  early_timeouts_left := EARLY_TIMEOUT_BUDGET;
  ghost_credit := 0;
  ghost_losses := 0;
  ghost_rnr_flag := false;
end;

-- Requester rules

rule "requester sends"
  !req_error & !req_rnr_wait & req_send < WQE_COUNT & link_request.count < CHANNEL_DEPTH
  & psn_distance(last_psn(req_send), first_psn(req_retire)) < PSN_WINDOW
==>
begin
  link_request.entry[link_request.count].wqe := req_send;
  link_request.entry[link_request.count].offset := req_send_offset;
  link_request.count := link_request.count + 1;
  req_send := req_send + 1;
  req_send_offset := 0;
  if req_high < req_send then req_high := req_send; end;
end;

rule "requester timeout"
  !req_error & !req_rnr_wait & req_retire < req_send & (!in_flight() | early_timeouts_left > 0)
==>
begin
  if in_flight() then
    early_timeouts_left := early_timeouts_left - 1;
    note_fault();
  else
    assert ghost_losses > 0 "timeout with nothing in flight and nothing lost";
    ghost_losses := ghost_losses - 1;
  end;
  retry_from_retire();
end;

rule "requester RNR timer"
  !req_error & req_rnr_wait
==>
begin
  req_rnr_wait := false;
  undefine req_rnr_psn;
end;

rule "requester receives"
  link_response.count > 0
==>
var packet: response_packet_t;
begin
  packet := link_response.entry[0];
  for i := 0 to CHANNEL_DEPTH - 2 do
    if i + 1 < link_response.count then link_response.entry[i] := link_response.entry[i + 1]; end;
  end;
  link_response.count := link_response.count - 1;
  undefine link_response.entry[link_response.count];
  if !req_error then
    switch packet.kind
    case ACK: requester_ack(packet.psn);
    case NAK_SEQ, NAK_RNR: requester_nak(packet.kind, packet.psn);
    case READ_RESPONSE: requester_read_response(packet.psn);
    case ATOMIC_ACK: requester_atomic_ack(packet.psn, packet.value);
    end;
  end;
end;

-- Responder rules

rule "responder receives"
  link_request.count > 0
==>
var packet: request_packet_t;
begin
  packet := link_request.entry[0];
  for i := 0 to CHANNEL_DEPTH - 2 do
    if i + 1 < link_request.count then link_request.entry[i] := link_request.entry[i + 1]; end;
  end;
  link_request.count := link_request.count - 1;
  undefine link_request.entry[link_request.count];
  responder_request(packet);
end;

rule "responder sends ACK"
  rsp_ack_queue.count > 0 & link_response.count < CHANNEL_DEPTH
==>
begin
  link_response.entry[link_response.count].kind := rsp_ack_queue.entry[0].kind;
  link_response.entry[link_response.count].psn := rsp_ack_queue.entry[0].psn;
  link_response.entry[link_response.count].value := 0;
  link_response.count := link_response.count + 1;
  for i := 0 to ACK_QUEUE_DEPTH - 2 do
    if i + 1 < rsp_ack_queue.count then rsp_ack_queue.entry[i] := rsp_ack_queue.entry[i + 1]; end;
  end;
  rsp_ack_queue.count := rsp_ack_queue.count - 1;
  undefine rsp_ack_queue.entry[rsp_ack_queue.count];
end;

-- ACKs queued ahead of a response leave first, so the builder's ACK
-- priority is modelled by holding responses while the ACK queue is busy.
rule "responder sends response"
  rsp_jobs.count > 0 & rsp_ack_queue.count = 0 & link_response.count < CHANNEL_DEPTH
==>
var job: response_job_t;
begin
  job := rsp_jobs.entry[0];
  link_response.entry[link_response.count].psn := job.psn;
  if wqe_kind(job.wqe) = READ_OP then
    link_response.entry[link_response.count].kind := READ_RESPONSE;
    link_response.entry[link_response.count].value := 0;
  else
    link_response.entry[link_response.count].kind := ATOMIC_ACK;
    if !job.replay then
      rsp_executions := rsp_executions + 1;
      assert rsp_executions = 1 "atomic executed twice";
      rsp_replay_value := rsp_memory;
      rsp_memory := rsp_memory + 1;
      rsp_replay := REPLAY_DONE;
    end;
    link_response.entry[link_response.count].value := rsp_replay_value;
  end;
  link_response.count := link_response.count + 1;

  if job.left > 1 then
    rsp_jobs.entry[0].left := job.left - 1;
    rsp_jobs.entry[0].psn := psn_add(job.psn, 1);
  else
    remove_job(0);
  end;

  -- owed ACK or NAK follows the last pending response
  if rsp_jobs.count = 0 & rsp_owed.valid then
    queue_ack(rsp_owed.kind, rsp_owed.psn);
    rsp_owed.valid := false;
    undefine rsp_owed.kind;
    undefine rsp_owed.psn;
  end;
end;

rule "application posts receive WQE"
  rsp_rq_posted < SEND_COUNT
==>
begin
  rsp_rq_posted := rsp_rq_posted + 1;
end;

-- Link faults

ruleset i: 0..CHANNEL_DEPTH-1 do
  rule "request dropped"
    i < link_request.count & drops_left > 0
  ==>
  begin
    for j := 0 to CHANNEL_DEPTH - 2 do
      if j >= i & j + 1 < link_request.count then link_request.entry[j] := link_request.entry[j + 1]; end;
    end;
    link_request.count := link_request.count - 1;
    undefine link_request.entry[link_request.count];
    drops_left := drops_left - 1;
    note_loss();
  end;

  rule "response dropped"
    i < link_response.count & drops_left > 0
  ==>
  begin
    for j := 0 to CHANNEL_DEPTH - 2 do
      if j >= i & j + 1 < link_response.count then link_response.entry[j] := link_response.entry[j + 1]; end;
    end;
    link_response.count := link_response.count - 1;
    undefine link_response.entry[link_response.count];
    drops_left := drops_left - 1;
    note_loss();
  end;

  rule "request duplicated"
    i < link_request.count & link_request.count < CHANNEL_DEPTH & duplicates_left > 0
  ==>
  begin
    for j := CHANNEL_DEPTH - 1 to 1 by -1 do
      if j > i & j <= link_request.count then link_request.entry[j] := link_request.entry[j - 1]; end;
    end;
    link_request.count := link_request.count + 1;
    duplicates_left := duplicates_left - 1;
    note_fault();
  end;

  rule "response duplicated"
    i < link_response.count & link_response.count < CHANNEL_DEPTH & duplicates_left > 0
  ==>
  begin
    for j := CHANNEL_DEPTH - 1 to 1 by -1 do
      if j > i & j <= link_response.count then link_response.entry[j] := link_response.entry[j - 1]; end;
    end;
    link_response.count := link_response.count + 1;
    duplicates_left := duplicates_left - 1;
    note_fault();
  end;
end;

-- A finished queue pair with a quiet link stays put.
rule "finished"
  (req_error | req_completed = WQE_COUNT) & !in_flight() & rsp_rq_posted = SEND_COUNT
==>
begin
end;

-- Properties

invariant "responder never runs ahead of what was sent"
  rsp_done <= req_high;

invariant "atomic executed at most once"
  rsp_executions <= 1;

cover "READ restarted inside its response"
  rsp_jobs.count > 0 & rsp_jobs.entry[0].wqe = 1 & rsp_jobs.entry[0].left = 1 & link_request.count > 0
  & link_request.entry[0].offset = 1;

invariant "clean finish delivered everything"
  (req_completed = WQE_COUNT & !req_error) -> rsp_done = WQE_COUNT;

liveness "every WQE completes"
  req_completed = WQE_COUNT;
