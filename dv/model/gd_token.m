-- Token protocol of the dynamic reconfiguration, message level

-- scenario
--   TOPO 3: triangle, epoch 0 avoids link 1-2, epochs 1 and 2 avoid link 0-2,
--           and link 0-2 may fail before the first start or during it
--   TOPO 4: four-switch ring, up*/down* rooted at switch 0, then at switch 2,
--           then back at switch 0 (the union of old and new is cyclic)
-- MUTANT selects a deliberate protocol fault for checking the checks; it is
-- 0 in the shipped model
const
  TOPO: 3;
  MUTANT: 0;
  FAIL: 2;

  NSW: TOPO;
  NVL: 1;
  NPORT: 3;
  CAP: 2;
  LINKQ: 2;
  NPKT: 1;
  MAXEPOCH: 2;
  DEADA: 0;
  DEADB: 2;

type
  sw_t: 0..NSW-1;
  port_t: 0..NPORT-1;
  vl_t: 0..NVL-1;
  epoch_t: 0..MAXEPOCH;
  pkt_t: 0..NPKT-1;
  slot_t: 0..CAP-1;
  count_t: 0..CAP;
  lslot_t: 0..LINKQ-1;
  lcount_t: 0..LINKQ;

  -- flat indices keep the generated verifier small
  ch_t: 0..NSW*NPORT*NVL-1;
  oport_t: 0..NSW*NPORT-1;
  link_t: 0..NSW*NPORT-1;

  kind_t: enum { START, TOKEN, DATA };

  msg_t: record
    kind: kind_t;
    vl: vl_t;
    epoch: epoch_t;
    dest: sw_t;
    id: pkt_t;
  end;

  entry_t: record
    out: port_t;
    dest: sw_t;
    epoch: epoch_t;
    id: pkt_t;
    oldflag: boolean;
  end;

  tok_t: enum { WAITING, DRAINING };

  pstate_t: enum { FLYING, DELIVERED, DROPPED };

var
  active: array [sw_t] of boolean;
  current: array [sw_t] of epoch_t;
  start_pending: array [sw_t] of boolean;
  inq: array [ch_t] of array [slot_t] of entry_t;
  inq_count: array [ch_t] of count_t;
  tok: array [ch_t] of tok_t;
  sent: array [ch_t] of boolean;
  tok_credit: array [ch_t] of boolean;

  nic_active: array [sw_t] of boolean;
  nic_current: array [sw_t] of epoch_t;
  nic_tok_sent: array [sw_t] of array [vl_t] of boolean;
  nic_tok_credit: array [sw_t] of array [vl_t] of boolean;
  nic_rx_epoch: array [sw_t] of array [vl_t] of epoch_t;

  linkq: array [link_t] of array [lslot_t] of msg_t;
  link_count: array [link_t] of lcount_t;

  pkt: array [pkt_t] of pstate_t;
  npkt: 0..NPKT;
  link_dead: boolean;
  dep: array [epoch_t] of array [oport_t] of array [port_t] of boolean;

function Ch(s: sw_t; p: port_t; v: vl_t): ch_t;
begin
  return (s * NPORT + p) * NVL + v;
end;

function Op(s: sw_t; p: port_t): oport_t;
begin
  return s * NPORT + p;
end;

-- topology
function PeerSw(s: sw_t; p: port_t): sw_t;
begin
  if p = 1 then return (s + 1) % NSW; endif;
  return (s + NSW - 1) % NSW;
end;

function PeerPort(p: port_t): port_t;
begin
  if p = 1 then return 2; endif;
  return 1;
end;

function PortDead(s: sw_t; p: port_t): boolean;
begin
  if !link_dead | p = 0 then return false; endif;
  return (s = DEADA & PeerSw(s, p) = DEADB) | (s = DEADB & PeerSw(s, p) = DEADA);
end;

-- routing functions
-- Port 1 leads to switch s+1 and port 2 to switch s-1.
function Route(e: epoch_t; s: sw_t; d: sw_t): port_t;
begin
  if d = s then return 0; endif;
  if TOPO = 3 then
    if e = 0 then
      -- avoid link 1-2
      if s = 0 then return (d = 1) ? 1 : 2; endif;
      return (s = 1) ? 2 : 1;
    endif;
    -- avoid link 0-2
    if s = 1 then return (d = 2) ? 1 : 2; endif;
    return (s = 0) ? 1 : 2;
  endif;
  if e = 1 then
    -- rooted at switch 2
    if s = 0 then return (d = 1) ? 1 : 2; endif;
    if s = 1 then return (d = 0) ? 2 : 1; endif;
    if s = 2 then return (d = 1) ? 2 : 1; endif;
    return (d = 0) ? 1 : 2;
  endif;
  -- rooted at switch 0
  if s = 0 then return (d = 3) ? 2 : 1; endif;
  if s = 1 then return (d = 2) ? 1 : 2; endif;
  if s = 2 then return (d = 3) ? 1 : 2; endif;
  return (d = 2) ? 2 : 1;
end;

-- Dependency of output port o on input port i at switch s under the routing
-- of epoch e, found by walking every source and destination pair.
function Depends(e: epoch_t; s: sw_t; i: port_t; o: port_t): boolean;
var at: sw_t; inport: port_t; outport: port_t; hops: 0..NSW+1;
begin
  for src: sw_t do
    for d: sw_t do
      if src != d then
        at := src;
        inport := 0;
        hops := 0;
        while hops <= NSW do
          outport := Route(e, at, d);
          if at = s & inport = i & outport = o then return true; endif;
          if outport = 0 then
            hops := NSW + 1;
          else
            inport := PeerPort(outport);
            at := PeerSw(at, outport);
            hops := hops + 1;
          endif;
        endwhile;
      endif;
    endfor;
  endfor;
  return false;
end;

-- channel state
function IsOld(s: sw_t; en: entry_t): boolean;
begin
  if MUTANT = 3 then return en.oldflag; endif;
  return en.epoch = current[s];
end;

function OldCount(s: sw_t; c: ch_t): count_t;
var n: count_t;
begin
  n := 0;
  for k: slot_t do
    if k < inq_count[c] then
      if IsOld(s, inq[c][k]) then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- An inactive input channel counts as holding its token.
function Processed(s: sw_t; p: port_t; v: vl_t): boolean;
begin
  if OldCount(s, Ch(s, p, v)) != 0 then return false; endif;
  if tok[Ch(s, p, v)] = DRAINING then return true; endif;
  return PortDead(s, p) & MUTANT != 2;
end;

function Sent(s: sw_t; o: port_t; v: vl_t): boolean;
begin
  return sent[Ch(s, o, v)] | PortDead(s, o);
end;

function MaskDone(s: sw_t; o: port_t; v: vl_t): boolean;
begin
  for i: port_t do
    if dep[current[s]][Op(s, o)][i] & !Processed(s, i, v) then
      if !(MUTANT = 4 & i = 0) then return false; endif;
    endif;
  endfor;
  return true;
end;

-- Link that feeds input port p of switch s.
function InLink(s: sw_t; p: port_t): link_t;
begin
  assert p != 0 "NIC links have no queue";
  return Op(PeerSw(s, p), PeerPort(p));
end;

-- Data packets in flight toward an input channel plus those buffered there,
-- which is what the sender's credit counter tracks.
function Occupied(s: sw_t; p: port_t; v: vl_t): 0..CAP+LINKQ;
var n: 0..CAP+LINKQ; l: link_t;
begin
  l := InLink(s, p);
  n := inq_count[Ch(s, p, v)];
  for k: lslot_t do
    if k < link_count[l] then
      if linkq[l][k].kind = DATA & linkq[l][k].vl = v then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- link queues
procedure Push(l: link_t; m: msg_t);
begin
  assert link_count[l] < LINKQ "link queue overflow";
  linkq[l][link_count[l]] := m;
  link_count[l] := link_count[l] + 1;
end;

procedure Pop(l: link_t);
begin
  for k: lslot_t do
    if k + 1 < link_count[l] then linkq[l][k] := linkq[l][k + 1]; endif;
  endfor;
  link_count[l] := link_count[l] - 1;
  undefine linkq[l][link_count[l]];
end;

procedure LoseLink(l: link_t);
begin
  for k: lslot_t do
    if k < link_count[l] then
      if linkq[l][k].kind = DATA then pkt[linkq[l][k].id] := DROPPED; endif;
    endif;
  endfor;
  link_count[l] := 0;
  undefine linkq[l];
end;

-- The model returns token credits at completion, later than the switch does.
-- That is enough because a channel carries one token per epoch, and a token
-- sent without its credit is flagged.
procedure ReturnTokenCredit(s: sw_t; p: port_t; v: vl_t);
begin
  if p = 0 then
    nic_tok_credit[s][v] := true;
  else
    tok_credit[Ch(PeerSw(s, p), PeerPort(p), v)] := true;
  endif;
end;

-- switch actions
procedure Activate(s: sw_t);
begin
  active[s] := true;
  start_pending[s] := true;
  for p: port_t do
    for v: vl_t do
      tok[Ch(s, p, v)] := WAITING;
      sent[Ch(s, p, v)] := false;
    endfor;
  endfor;
end;

procedure Complete(s: sw_t);
begin
  active[s] := false;
  current[s] := current[s] + 1;
  undefine start_pending[s];
  for p: port_t do
    for v: vl_t do
      if tok[Ch(s, p, v)] = DRAINING then ReturnTokenCredit(s, p, v); endif;
      undefine tok[Ch(s, p, v)];
      undefine sent[Ch(s, p, v)];
    endfor;
  endfor;
end;

procedure Remove(c: ch_t; k: slot_t);
begin
  for j: slot_t do
    if j >= k & j + 1 < inq_count[c] then inq[c][j] := inq[c][j + 1]; endif;
  endfor;
  inq_count[c] := inq_count[c] - 1;
  undefine inq[c][inq_count[c]];
end;

procedure SwitchReceive(s: sw_t; p: port_t; m: msg_t);
var e: epoch_t; o: port_t; en: entry_t; c: ch_t;
begin
  switch m.kind
  case START:
    if !active[s] & m.epoch = current[s] + 1 then
      Activate(s);
    elsif active[s] & m.epoch = current[s] + 1 then
      -- duplicate from another neighbour
    elsif !active[s] & m.epoch = current[s] then
      -- late duplicate after completion
    else
      error "start token not expected";
    endif;

  case TOKEN:
    if !active[s] & m.epoch = current[s] + 1 & MUTANT != 1 then
      Activate(s);
    endif;
    if !active[s] | m.epoch != current[s] + 1 then
      error "reconfiguration token not expected";
    endif;
    c := Ch(s, p, m.vl);
    if tok[c] != WAITING then
      error "second token on one input channel";
    endif;
    tok[c] := DRAINING;

  case DATA:
    c := Ch(s, p, m.vl);
    if active[s] & tok[c] != WAITING then
      e := current[s] + 1;
    else
      e := current[s];
    endif;
    if m.epoch != e then
      error "packet routed by two functions";
    endif;
    o := Route(e, s, m.dest);
    if PortDead(s, o) then
      if e != current[s] then error "new packet routed to a dead link"; endif;
      pkt[m.id] := DROPPED;
    else
      assert inq_count[c] < CAP "input buffer overrun";
      en.out := o;
      en.dest := m.dest;
      en.epoch := e;
      en.id := m.id;
      en.oldflag := (e = current[s]);
      inq[c][inq_count[c]] := en;
      inq_count[c] := inq_count[c] + 1;
    endif;
  endswitch;
end;

procedure NicReceive(n: sw_t; m: msg_t);
begin
  switch m.kind
  case START:
    if nic_active[n] | m.epoch != nic_current[n] + 1 then
      error "start token not expected at NIC";
    endif;
    nic_active[n] := true;
    for v: vl_t do
      nic_tok_sent[n][v] := false;
    endfor;

  case TOKEN:
    if m.epoch != nic_rx_epoch[n][m.vl] + 1 then
      error "reconfiguration token not expected at NIC";
    endif;
    if !nic_active[n] & nic_current[n] < m.epoch then
      error "reconfiguration token ahead of start token at NIC";
    endif;
    nic_rx_epoch[n][m.vl] := m.epoch;
    tok_credit[Ch(n, 0, m.vl)] := true;

  case DATA:
    if m.dest != n then error "packet delivered to the wrong NIC"; endif;
    if m.epoch != nic_rx_epoch[n][m.vl] then
      error "old and new packets out of order on a channel";
    endif;
    if pkt[m.id] != FLYING then error "packet delivered twice"; endif;
    pkt[m.id] := DELIVERED;
  endswitch;
end;

-- Links between a NIC and its switch are modelled without delay.
procedure Send(s: sw_t; p: port_t; m: msg_t);
begin
  if p = 0 then
    NicReceive(s, m);
  else
    Push(Op(s, p), m);
  endif;
end;

-- scenario state
function AllIdleAt(e: epoch_t): boolean;
begin
  for s: sw_t do
    if active[s] | current[s] != e then return false; endif;
  endfor;
  return true;
end;

function Quiet(): boolean;
begin
  for l: link_t do
    if link_count[l] != 0 then return false; endif;
  endfor;
  for c: ch_t do
    if inq_count[c] != 0 then return false; endif;
  endfor;
  return true;
end;

function Finished(): boolean;
begin
  if !AllIdleAt(MAXEPOCH) | !Quiet() | npkt < NPKT then return false; endif;
  for n: sw_t do
    if nic_active[n] then return false; endif;
  endfor;
  return true;
end;

procedure Init();
begin
  undefine start_pending;
  undefine inq;
  undefine tok;
  undefine sent;
  undefine nic_tok_sent;
  undefine linkq;
  undefine pkt;
  npkt := 0;
  link_dead := false;
  for s: sw_t do
    active[s] := false;
    current[s] := 0;
    nic_active[s] := false;
    nic_current[s] := 0;
    for v: vl_t do
      nic_tok_credit[s][v] := true;
      nic_rx_epoch[s][v] := 0;
    endfor;
  endfor;
  for c: ch_t do
    inq_count[c] := 0;
    tok_credit[c] := true;
  endfor;
  for l: link_t do
    link_count[l] := 0;
  endfor;
  for e: epoch_t do
    for s: sw_t do
      for o: port_t do
        for i: port_t do
          dep[e][Op(s, o)][i] := Depends(e, s, i, o);
        endfor;
      endfor;
    endfor;
  endfor;
end;

startstate "idle"
  Init();
end;

-- firmware and faults
-- Firmware starts switch 0 only. The other switches see the same start
-- tokens that any first switch would send.
ruleset e: 1..MAXEPOCH do
  rule "firmware start"
    AllIdleAt(e - 1)
  ==>
    Activate(0);
  end;
end;

-- FAIL 1 takes link 0-2 down before the first start, FAIL 2 at any time
-- before the first completion at either end.
rule "link fails"
  TOPO = 3 & FAIL != 0 & !link_dead & current[DEADA] = 0 & current[DEADB] = 0
  & (FAIL = 2 | AllIdleAt(0))
==>
  link_dead := true;
  LoseLink(Op(DEADA, 2));
  LoseLink(Op(DEADB, 1));
end;

-- NIC side
ruleset n: sw_t; d: sw_t; v: vl_t do
  rule "NIC injects"
    d != n & npkt < NPKT & inq_count[Ch(n, 0, v)] < CAP
  ==>
  var m: msg_t;
  begin
    m.kind := DATA;
    m.vl := v;
    m.dest := d;
    m.id := npkt;
    if nic_active[n] & nic_tok_sent[n][v] then
      m.epoch := nic_current[n] + 1;
    else
      m.epoch := nic_current[n];
    endif;
    pkt[npkt] := FLYING;
    SwitchReceive(n, 0, m);
    npkt := npkt + 1;
  end;
end;

ruleset n: sw_t; v: vl_t do
  rule "NIC sends token"
    nic_active[n] & !nic_tok_sent[n][v]
  ==>
  var m: msg_t;
  begin
    if !nic_tok_credit[n][v] then error "NIC token sent without token credit"; endif;
    m.kind := TOKEN;
    m.vl := v;
    m.epoch := nic_current[n] + 1;
    SwitchReceive(n, 0, m);
    nic_tok_sent[n][v] := true;
    nic_tok_credit[n][v] := false;
    if forall w: vl_t do nic_tok_sent[n][w] end then
      nic_active[n] := false;
      nic_current[n] := nic_current[n] + 1;
      undefine nic_tok_sent[n];
    endif;
  end;
end;

-- link delivery
ruleset s: sw_t; p: port_t do
  rule "switch link delivers"
    p != 0 & link_count[Op(s, p)] > 0
  ==>
  var m: msg_t;
  begin
    m := linkq[Op(s, p)][0];
    Pop(Op(s, p));
    SwitchReceive(PeerSw(s, p), PeerPort(p), m);
  end;

end;

ruleset s: sw_t do
  rule "start tokens sent"
    active[s] & start_pending[s]
    & forall p: port_t do p = 0 | PortDead(s, p) | link_count[Op(s, p)] < LINKQ end
  ==>
  var m: msg_t;
  begin
    m.kind := START;
    m.epoch := current[s] + 1;
    for p: port_t do
      if !PortDead(s, p) then Send(s, p, m); endif;
    endfor;
    start_pending[s] := false;
  end;
end;

-- switch channels
ruleset s: sw_t; p: port_t; v: vl_t do
  -- The start token goes first on a port, so an IDLE neighbour is started
  -- before it sees the reconfiguration token.
  rule "output token sent"
    active[s] & !Sent(s, p, v) & MaskDone(s, p, v)
    & (!start_pending[s] | MUTANT = 1)
    & (p = 0 | link_count[Op(s, p)] < LINKQ)
  ==>
  var m: msg_t;
  begin
    if !tok_credit[Ch(s, p, v)] then error "token sent without token credit"; endif;
    m.kind := TOKEN;
    m.vl := v;
    m.epoch := current[s] + 1;
    sent[Ch(s, p, v)] := true;
    tok_credit[Ch(s, p, v)] := false;
    Send(s, p, m);
  end;
end;

-- Any packet at the head of its VOQ may leave, so new packets can pass old
-- packets of the same channel that wait for another output.
ruleset s: sw_t; p: port_t; v: vl_t; k: slot_t do
  rule "packet forwarded"
    k < inq_count[Ch(s, p, v)]
    & !(exists j: slot_t do
          j < k & inq[Ch(s, p, v)][j].out = inq[Ch(s, p, v)][k].out
        end)
  ==>
  var en: entry_t; o: port_t; m: msg_t; blocked: boolean;
  begin
    en := inq[Ch(s, p, v)][k];
    o := en.out;
    blocked := false;
    if PortDead(s, o) then
      if !IsOld(s, en) then error "new packet queued for a dead link"; endif;
      pkt[en.id] := DROPPED;
    else
      if !IsOld(s, en) & !Sent(s, o, v) & MUTANT != 5 then blocked := true; endif;
      if o != 0 then
        if link_count[Op(s, o)] >= LINKQ then blocked := true; endif;
        if Occupied(PeerSw(s, o), PeerPort(o), v) >= CAP then blocked := true; endif;
      endif;
      if !blocked then
        m.kind := DATA;
        m.vl := v;
        m.dest := en.dest;
        m.epoch := en.epoch;
        m.id := en.id;
        Send(s, o, m);
      endif;
    endif;
    if !blocked then Remove(Ch(s, p, v), k); endif;
  end;
end;

ruleset s: sw_t do
  rule "reconfiguration complete"
    active[s]
    & (forall p: port_t do forall v: vl_t do
         Processed(s, p, v) & Sent(s, p, v)
       end end)
  ==>
    Complete(s);
  end;
end;

rule "scenario restarts"
  Finished()
==>
  Init();
end;

-- checks
invariant "queued packets belong to the current or the next function"
  forall s: sw_t do forall p: port_t do forall v: vl_t do forall k: slot_t do
    k < inq_count[Ch(s, p, v)] ->
      (inq[Ch(s, p, v)][k].epoch = current[s]
       | (active[s] & inq[Ch(s, p, v)][k].epoch = current[s] + 1))
  end end end end;

invariant "every packet accounted for when quiet"
  Quiet() -> forall i: pkt_t do i < npkt -> pkt[i] != FLYING end;

liveness "every reconfiguration completes"
  Finished();
