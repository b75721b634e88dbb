-- Reconf path of one switch, cycle by cycle

-- Two inputs and two outputs on one VL. Destination d leaves on output d,
-- and destination 2 is the multicast group {0, 1}. The functions of epochs 0
-- and 2 carry input i only to output i, and that of epoch 1 carries any input
-- anywhere, so the masks are the diagonal for the first reconfiguration and
-- full for the second. Input 0 may lose its link and get it back once IDLE.
-- MUTANT selects a deliberate fault for checking the checks; it is 0 in the
-- shipped model.
const
  MUTANT: 0;

  NIN: 2;
  NOUT: 2;
  NDEST: 3;
  QCAP: 2;
  NPKT: 3;
  MAXREC: 2;
  MCWAIT: 1;

type
  in_t: 0..NIN-1;
  out_t: 0..NOUT-1;
  dest_t: 0..NDEST-1;
  bank_t: 0..1;
  qslot_t: 0..QCAP-1;
  qcount_t: 0..QCAP;
  pkt_t: 0..NPKT-1;
  holder_t: 0..NIN;

  kind_t: enum { HDR, TOK, ENDMARK };
  act_t: enum { NONE, SEND0, SEND1, SENDMC, TOKEN, DOWN, UP };
  tok_t: enum { WAITING, DRAINING };

  stage_t: record
    valid: boolean;
    kind: kind_t;
    dest: dest_t;
    bank: bank_t;
    id: pkt_t;
  end;

  desc_t: record
    dest: dest_t;
    bank: bank_t;
    id: pkt_t;
  end;

  req_t: record
    valid: boolean;
    id: pkt_t;
  end;

var
  active: boolean;
  current: bank_t;
  nrec: 0..MAXREC;
  npkt: 0..NPKT;

  -- per input
  link_up: array [in_t] of boolean;
  link_fell: boolean;
  rx: array [in_t] of stage_t;
  rt: array [in_t] of stage_t;
  voq: array [in_t] of array [qslot_t] of desc_t;
  qn: array [in_t] of qcount_t;
  outstanding: array [in_t] of array [bank_t] of 0..NPKT;
  bank_sel: array [in_t] of bank_t;
  tok: array [in_t] of tok_t;
  tok_in: array [in_t] of boolean;
  end_seen: array [in_t] of boolean;
  processed_q: array [in_t] of boolean;
  req: array [in_t] of req_t;
  granted_q: array [in_t] of boolean;
  tail_q: array [in_t] of boolean;
  tail_bank_q: array [in_t] of bank_t;
  mc_wait: array [in_t] of 0..MCWAIT;

  -- per output
  reduce_q: array [out_t] of boolean;
  tok_req_q: array [out_t] of boolean;
  in_stream: array [out_t] of boolean;
  sent_q: array [out_t] of boolean;

  -- one multicast reservation at a time
  holder: holder_t;

  -- delivered packet ids, for loss and duplication
  done: array [pkt_t] of boolean;

function Mask(o: out_t; i: in_t): boolean;
begin
  return nrec = 1 | o = i;
end;

function Uses(d: dest_t; o: out_t): boolean;
begin
  return d = 2 | d = o;
end;

function Inactive(i: in_t): boolean;
begin
  if MUTANT = 1 then return !link_up[i]; endif;
  return end_seen[i];
end;

function ProcessedNow(i: in_t): boolean;
begin
  return active & outstanding[i][current] = 0
         & (tok[i] = DRAINING | Inactive(i));
end;

-- Old packets of input i that are still upstream of voq or in it.
function OldPending(i: in_t): boolean;
begin
  if outstanding[i][current] != 0 then return true; endif;
  if rt[i].valid & rt[i].kind = HDR & rt[i].bank = current then return true; endif;
  return rx[i].valid & rx[i].kind = HDR & bank_sel[i] = current;
end;

-- Same-cycle view of an output for the matching stage.
function OutFree(o: out_t; i: in_t): boolean;
begin
  if tok_req_q[o] & !in_stream[o] & MUTANT != 5 then return false; endif;
  if holder != NIN & holder != i then
    if Uses(voq[holder][0].dest, o) then return false; endif;
  endif;
  return true;
end;

-- New packets wait for the token on every output of their copy set.
function Eligible(i: in_t): boolean;
begin
  if voq[i][0].bank = current then return true; endif;
  for o: out_t do
    if Uses(voq[i][0].dest, o) & !sent_q[o] then return false; endif;
  endfor;
  return true;
end;

function Quiet(): boolean;
begin
  for i: in_t do
    if rx[i].valid | rt[i].valid | qn[i] != 0 | tail_q[i] then return false; endif;
  endfor;
  return true;
end;

procedure ClearStage(var st: stage_t);
begin
  undefine st;
  st.valid := false;
end;

procedure Init();
begin
  undefine voq;
  undefine tok;
  undefine tail_bank_q;
  undefine done;
  active := false;
  current := 0;
  nrec := 0;
  npkt := 0;
  link_fell := false;
  holder := NIN;
  for i: in_t do
    link_up[i] := true;
    ClearStage(rx[i]);
    ClearStage(rt[i]);
    qn[i] := 0;
    outstanding[i][0] := 0;
    outstanding[i][1] := 0;
    bank_sel[i] := 0;
    tok_in[i] := false;
    end_seen[i] := false;
    processed_q[i] := false;
    undefine req[i];
    req[i].valid := false;
    granted_q[i] := false;
    tail_q[i] := false;
    mc_wait[i] := 0;
  endfor;
  for o: out_t do
    reduce_q[o] := false;
    tok_req_q[o] := false;
    in_stream[o] := false;
    sent_q[o] := false;
  endfor;
end;

procedure Start();
begin
  active := true;
  for i: in_t do
    tok[i] := WAITING;
  endfor;
end;

-- One clock edge. a0 and a1 are what arrives on the two input links.
procedure Cycle(a0: act_t; a1: act_t; fw_start: boolean);
var
  act: array [in_t] of act_t;
  grant: array [in_t] of boolean;
  taken: array [out_t] of boolean;
  processed_now: array [in_t] of boolean;
  all_ok: boolean;
  has_req: boolean;
  next_req: array [in_t] of req_t;
  complete: boolean;
  d: desc_t;
  st: stage_t;
begin
  act[0] := a0;
  act[1] := a1;

  -- request stage sees the queues before this cycle's grants
  for i: in_t do
    undefine next_req[i];
    next_req[i].valid := qn[i] != 0;
    if qn[i] != 0 then next_req[i].id := voq[i][0].id; endif;
  endfor;

  -- processed and completion use this cycle's counts
  for i: in_t do
    processed_now[i] := ProcessedNow(i);
  endfor;
  complete := active;
  for i: in_t do
    if !processed_now[i] then complete := false; endif;
  endfor;
  for o: out_t do
    if !sent_q[o] then complete := false; endif;
  endfor;

  -- matching stage with the bypass of last cycle's grants
  for o: out_t do
    taken[o] := false;
  endfor;
  for i: in_t do
    grant[i] := false;
    -- A head granted last cycle is replaced by the next descriptor.
    if granted_q[i] & MUTANT != 3 then
      has_req := qn[i] != 0;
    else
      has_req := req[i].valid;
      if has_req & qn[i] = 0 then error "request for an empty queue granted"; endif;
      if has_req then
        if voq[i][0].id != req[i].id then error "descriptor granted twice"; endif;
      endif;
    endif;
    if has_req then
      all_ok := Eligible(i);
      for o: out_t do
        if Uses(voq[i][0].dest, o) & (taken[o] | !OutFree(o, i)) then
          all_ok := false;
        endif;
      endfor;
      if all_ok then
        grant[i] := true;
        for o: out_t do
          if Uses(voq[i][0].dest, o) then
            taken[o] := true;
            if voq[i][0].bank = current & in_stream[o] & active then
              error "old packet granted behind the token";
            endif;
            if voq[i][0].bank != current & !in_stream[o] then
              error "new packet granted ahead of the token";
            endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;

  -- multicast wait and the single reservation
  for i: in_t do
    if qn[i] != 0 & !grant[i] then
      if voq[i][0].dest = 2 & (Eligible(i) | MUTANT = 2) then
        if mc_wait[i] < MCWAIT then
          mc_wait[i] := mc_wait[i] + 1;
        elsif holder = NIN then
          holder := i;
        endif;
      else
        mc_wait[i] := 0;
        if holder = i then holder := NIN; endif;
      endif;
    else
      mc_wait[i] := 0;
      if holder = i then holder := NIN; endif;
    endif;
  endfor;

  -- tx puts the token in at a packet boundary
  for o: out_t do
    if tok_req_q[o] & !in_stream[o] & !taken[o] then
      for i: in_t do
        if Mask(o, i) & OldPending(i) then
          error "token sent before a masked input drained";
        endif;
      endfor;
      in_stream[o] := true;
    endif;
  endfor;

  -- tail reads retire the packets granted last cycle
  for i: in_t do
    if tail_q[i] then
      outstanding[i][tail_bank_q[i]] := outstanding[i][tail_bank_q[i]] - 1;
      tail_q[i] := false;
      undefine tail_bank_q[i];
    endif;
    if grant[i] then
      tail_q[i] := true;
      tail_bank_q[i] := voq[i][0].bank;
      if !isundefined(done[voq[i][0].id]) then error "packet granted twice"; endif;
      done[voq[i][0].id] := true;
      for k: qslot_t do
        if k + 1 < qn[i] then voq[i][k] := voq[i][k + 1]; endif;
      endfor;
      qn[i] := qn[i] - 1;
      undefine voq[i][qn[i]];
    endif;
  endfor;

  -- registered stages of reconf
  for o: out_t do
    sent_q[o] := in_stream[o];
    tok_req_q[o] := active & reduce_q[o] & !in_stream[o];
    reduce_q[o] := active;
    for i: in_t do
      if Mask(o, i) & !processed_q[i] then reduce_q[o] := false; endif;
    endfor;
  endfor;
  for i: in_t do
    processed_q[i] := processed_now[i];
  endfor;

  -- completion swaps the banks
  if complete then
    active := false;
    current := 1 - current;
    nrec := nrec + 1;
    holder := NIN;
    for i: in_t do
      undefine tok[i];
      tok_in[i] := false;
      processed_q[i] := false;
      if MUTANT != 4 then bank_sel[i] := current; endif;
    endfor;
    for o: out_t do
      reduce_q[o] := false;
      tok_req_q[o] := false;
      in_stream[o] := false;
      sent_q[o] := false;
    endfor;
  endif;

  for i: in_t do
    granted_q[i] := grant[i];
    req[i] := next_req[i];
  endfor;

  -- header path: rt to voq, rx to rt, link to rx
  for i: in_t do
    if rt[i].valid then
      switch rt[i].kind
      case HDR:
        if qn[i] >= QCAP then error "voq overflow"; endif;
        d.dest := rt[i].dest;
        d.bank := rt[i].bank;
        d.id := rt[i].id;
        voq[i][qn[i]] := d;
        qn[i] := qn[i] + 1;
        outstanding[i][rt[i].bank] := outstanding[i][rt[i].bank] + 1;
      case TOK:
        if !active then error "token marker reached voq while idle"; endif;
        tok[i] := DRAINING;
      case ENDMARK:
        end_seen[i] := true;
      endswitch;
    endif;

    ClearStage(st);
    if rx[i].valid then
      st := rx[i];
      switch rx[i].kind
      case HDR:
        st.bank := bank_sel[i];
        if !active & st.bank != current then
          error "packet routed by the stale bank while idle";
        endif;
      case TOK:
        bank_sel[i] := 1 - current;
      else
      endswitch;
    endif;
    rt[i] := st;

    ClearStage(st);
    switch act[i]
    case SEND0, SEND1, SENDMC:
      st.valid := true;
      st.kind := HDR;
      st.id := npkt;
      npkt := npkt + 1;
      switch act[i]
      case SEND0: st.dest := 0;
      case SEND1: st.dest := 1;
      else st.dest := 2;
      endswitch;
    case TOKEN:
      if !active then Start(); endif;
      st.valid := true;
      st.kind := TOK;
      tok_in[i] := true;
    case DOWN:
      link_up[i] := false;
      link_fell := true;
      st.valid := true;
      st.kind := ENDMARK;
    case UP:
      link_up[i] := true;
      end_seen[i] := false;
    else
    endswitch;
    rx[i] := st;
  endfor;

  if fw_start then Start(); endif;
end;

-- The upstream sender holds one credit per voq slot.
function HasCredit(i: in_t): boolean;
var n: 0..QCAP+2;
begin
  n := qn[i];
  if rx[i].valid & rx[i].kind = HDR then n := n + 1; endif;
  if rt[i].valid & rt[i].kind = HDR then n := n + 1; endif;
  return n < QCAP;
end;

-- Function the upstream switch uses for what it sends on input i.
function UpstreamEpoch(i: in_t): 0..MAXREC;
begin
  return tok_in[i] ? nrec + 1 : nrec;
end;

-- What may arrive on input i this cycle.
function Allowed(i: in_t; a: act_t): boolean;
begin
  switch a
  case NONE:
    return true;
  case SEND0:
    return link_up[i] & HasCredit(i) & npkt < NPKT & (UpstreamEpoch(i) = 1 | i = 0);
  case SEND1:
    return link_up[i] & HasCredit(i) & npkt < NPKT & (UpstreamEpoch(i) = 1 | i = 1);
  case SENDMC:
    return i = 1 & link_up[i] & HasCredit(i) & npkt < NPKT & UpstreamEpoch(i) = 1;
  case TOKEN:
    return link_up[i] & !tok_in[i] & nrec < MAXREC;
  case DOWN:
    return i = 0 & link_up[i] & !link_fell;
  case UP:
    return !link_up[i] & !active & !rx[i].valid & !rt[i].valid & end_seen[i];
  endswitch;
  return false;
end;

function IsSend(a: act_t): boolean;
begin
  return a = SEND0 | a = SEND1 | a = SENDMC;
end;

function Finished(): boolean;
begin
  return !active & nrec = MAXREC & npkt = NPKT & Quiet();
end;

startstate "reset"
  Init();
end;

ruleset a0: act_t; a1: act_t; fw_start: boolean do
  rule "clock"
    Allowed(0, a0) & Allowed(1, a1) & !Finished()
    & (!fw_start | (!active & nrec < MAXREC))
    & npkt + (IsSend(a0) ? 1 : 0) + (IsSend(a1) ? 1 : 0) <= NPKT
  ==>
    Cycle(a0, a1, fw_start);
  end;
end;

rule "scenario restarts"
  Finished()
==>
  for k: pkt_t do
    if isundefined(done[k]) then error "packet lost"; endif;
  endfor;
  Init();
end;

invariant "old count matches the queue"
  forall i: in_t do
    outstanding[i][0] + outstanding[i][1]
    = qn[i] + (tail_q[i] ? 1 : 0)
  end;

liveness "every reconfiguration completes and every packet leaves"
  Finished();
