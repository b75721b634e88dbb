-- Token protocol of the dynamic reconfiguration, message level

-- Two routing functions take turns, and epochs are counted modulo 2, so the
-- model can reconfigure forever.
--   TOPO 3: triangle. Function 0 avoids link 1-2 and function 1 avoids link
--           0-2. With FAIL 1, link 0-2 may fail while every switch is at
--           epoch 0, and the fabric is repaired (restarted) once it is quiet
--           and IDLE at epoch 1.
--   TOPO 4: four-switch ring, up*/down* rooted at switch 0 and at switch 2
--           (the union of the two is cyclic).
-- LATENCY 1 makes every link between switches a FIFO. With LATENCY 0 every
-- message goes straight into the next switch.
-- A packet's destination is abstracted to its path: at each switch it may
-- take any output that its function's channel dependencies allow from the
-- input it came in on. With STALE 1 one reconfiguration token of a wrong
-- epoch may be sent once per run on one link between switches. The receiver
-- discards it and returns its token credit at once. MUTANT selects a
-- deliberate protocol fault for checking the checks; it is 0 in the shipped
-- model.
const
  TOPO: 3;
  NVL: 2;
  NPKT: 0;
  FAIL: 1;
  LATENCY: 0;
  STALE: 1;
  MUTANT: 0;

  NSW: TOPO;
  NPORT: 3;
  CAP: 2;
  NEPOCH: 2;
  DEADA: 0;
  DEADB: 2;

type
  sw_t: 0..NSW-1;
  port_t: 0..NPORT-1;
  vl_t: scalarset(NVL);
  epoch_t: 0..NEPOCH-1;
  count_t: 0..CAP;
  inflight_t: 0..NPKT;
  starts_t: 0..2;

  -- packets of one VOQ, by the function that routes them
  slot_t: enum { CUR, NXT };

  tok_t: enum { WAITING, DRAINING };

  -- one direction of a link on one VL: packets ahead of the token, the
  -- token, and packets behind it
  lane_t: record
    pre: count_t;
    pre_epoch: epoch_t;
    tok: boolean;
    tok_epoch: epoch_t;
    post: count_t;
    credit: count_t;
    tok_credit: boolean;
    -- a token of a wrong epoch, not ordered with the packets
    stale: boolean;
  end;

var
  active: array [sw_t] of boolean;
  current: array [sw_t] of epoch_t;
  start_pending: array [sw_t] of boolean;
  tok: array [sw_t] of array [port_t] of array [vl_t] of tok_t;
  sent: array [sw_t] of array [port_t] of array [vl_t] of boolean;
  voq: array [sw_t] of array [port_t] of array [vl_t] of
         array [port_t] of array [slot_t] of count_t;

  -- lane[s][p] is the link out of port p of switch s; port 0 is the NIC's
  lane: array [sw_t] of array [port_t] of array [vl_t] of lane_t;
  starts: array [sw_t] of array [port_t] of starts_t;
  start_epoch: array [sw_t] of array [port_t] of epoch_t;
  nic_tok_credit: array [sw_t] of array [vl_t] of boolean;

  nic_current: array [sw_t] of epoch_t;
  nic_rx_epoch: array [sw_t] of array [vl_t] of epoch_t;

  inflight: inflight_t;
  link_dead: boolean;
  stale_left: boolean;
  dep: array [epoch_t] of array [sw_t] of array [port_t] of
         array [port_t] of boolean;

function Next(e: epoch_t): epoch_t;
begin
  return (e + 1) % NEPOCH;
end;

-- topology: port 1 leads to switch s+1 and port 2 to switch s-1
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

function PortTo(s: sw_t; t: sw_t): port_t;
begin
  if t = s then return 0; endif;
  if t = (s + 1) % NSW then return 1; endif;
  return 2;
end;

function PortDead(s: sw_t; p: port_t): boolean;
begin
  if !link_dead | p = 0 then return false; endif;
  return (s = DEADA & PeerSw(s, p) = DEADB) | (s = DEADB & PeerSw(s, p) = DEADA);
end;

-- routing functions
function RootZero(s: sw_t; d: sw_t): port_t;
begin
  if s = 0 then return (d = 3) ? 2 : 1; endif;
  if s = 1 then return (d = 2) ? 1 : 2; endif;
  if s = 2 then return (d = 3) ? 1 : 2; endif;
  return (d = 2) ? 2 : 1;
end;

function Route(e: epoch_t; s: sw_t; d: sw_t): port_t;
var hub: sw_t; root: sw_t;
begin
  if d = s then return 0; endif;
  -- switch e carries the traffic between the other two
  if TOPO = 3 then
    hub := e;
    if s != hub & d != hub then return PortTo(s, hub); endif;
    return PortTo(s, d);
  endif;
  -- the ring is the same seen from every switch, so rotate the root to 0
  root := e * 2;
  return RootZero((s + NSW - root) % NSW, (d + NSW - root) % NSW);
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
function Buffered(s: sw_t; p: port_t; v: vl_t): count_t;
var n: 0..NPORT*CAP*2;
begin
  n := 0;
  for o: port_t do
    n := n + voq[s][p][v][o][CUR] + voq[s][p][v][o][NXT];
  endfor;
  return n;
end;

function OldCount(s: sw_t; p: port_t; v: vl_t): count_t;
var n: 0..NPORT*CAP;
begin
  n := 0;
  for o: port_t do
    n := n + voq[s][p][v][o][CUR];
  endfor;
  return n;
end;

-- The function that routes a packet arriving on an input channel.
function InEpoch(s: sw_t; p: port_t; v: vl_t): epoch_t;
begin
  if active[s] then
    if tok[s][p][v] = DRAINING then return Next(current[s]); endif;
  endif;
  return current[s];
end;

-- An input channel of a dead port counts as holding its token.
function Processed(s: sw_t; p: port_t; v: vl_t): boolean;
begin
  if OldCount(s, p, v) != 0 then return false; endif;
  if tok[s][p][v] = DRAINING then return true; endif;
  return PortDead(s, p) & MUTANT != 2;
end;

-- Every gate is open while IDLE.
function Sent(s: sw_t; o: port_t; v: vl_t): boolean;
begin
  if !active[s] then return true; endif;
  return sent[s][o][v] | PortDead(s, o);
end;

function MaskDone(s: sw_t; o: port_t; v: vl_t): boolean;
begin
  for i: port_t do
    if dep[current[s]][s][o][i] & !Processed(s, i, v) then
      if !(MUTANT = 4 & i = 0) then return false; endif;
    endif;
  endfor;
  return true;
end;

-- Data credit returns to the sender at once, which only adds orders.
procedure ReturnCredit(s: sw_t; p: port_t; v: vl_t);
begin
  if p != 0 & !PortDead(s, p) then
    lane[PeerSw(s, p)][PeerPort(p)][v].credit := lane[PeerSw(s, p)][PeerPort(p)][v].credit + 1;
  endif;
end;

-- The model returns token credits at completion, later than the switch does.
-- That is enough because a channel carries one token per epoch, and a token
-- sent without its credit is flagged.
procedure ReturnTokenCredit(s: sw_t; p: port_t; v: vl_t);
begin
  if p = 0 then
    if nic_tok_credit[s][v] then error "token credit returned to a NIC that holds it"; endif;
    nic_tok_credit[s][v] := true;
  elsif !PortDead(s, p) then
    alias l: lane[PeerSw(s, p)][PeerPort(p)][v] do
      if l.tok_credit then error "token credit returned to a sender that holds it"; endif;
      l.tok_credit := true;
    end;
  endif;
end;

-- switch actions
procedure Activate(s: sw_t);
begin
  active[s] := true;
  start_pending[s] := true;
  for p: port_t do
    for v: vl_t do
      tok[s][p][v] := WAITING;
      sent[s][p][v] := false;
    endfor;
  endfor;
end;

procedure Complete(s: sw_t);
begin
  active[s] := false;
  current[s] := Next(current[s]);
  undefine start_pending[s];
  for p: port_t do
    for v: vl_t do
      if tok[s][p][v] = DRAINING then ReturnTokenCredit(s, p, v); endif;
      -- new packets queued now are routed by the current function
      if MUTANT != 3 then
        for o: port_t do
          voq[s][p][v][o][CUR] := voq[s][p][v][o][NXT];
          voq[s][p][v][o][NXT] := 0;
        endfor;
      endif;
    endfor;
  endfor;
  undefine tok[s];
  undefine sent[s];
end;


procedure SwitchReceiveStart(s: sw_t; e: epoch_t);
begin
  if !active[s] & e = Next(current[s]) then
    Activate(s);
  elsif active[s] & e = Next(current[s]) then
    -- duplicate from another neighbour
  elsif !active[s] & e = current[s] then
    -- late duplicate after completion
  else
    error "start token not expected";
  endif;
end;

procedure SwitchReceiveToken(s: sw_t; p: port_t; v: vl_t; e: epoch_t);
begin
  if !active[s] & e = Next(current[s]) & MUTANT != 1 then
    Activate(s);
  endif;
  if !active[s] then
    error "reconfiguration token not expected";
  endif;
  if e != Next(current[s]) then
    error "reconfiguration token not expected";
  endif;
  if tok[s][p][v] != WAITING then
    error "second token on one input channel";
  endif;
  tok[s][p][v] := DRAINING;
end;

-- The NIC answers the start token with its tokens on every VL at once.
procedure NicReceiveStart(n: sw_t; e: epoch_t);
begin
  if e != Next(nic_current[n]) then
    error "start token not expected at NIC";
  endif;
  for v: vl_t do
    if !nic_tok_credit[n][v] then error "NIC token sent without token credit"; endif;
    SwitchReceiveToken(n, 0, v, e);
    nic_tok_credit[n][v] := false;
  endfor;
  nic_current[n] := e;
end;

-- A packet of function e arrives on input channel (s, p, v) and is queued
-- for output o, which the caller has picked from the dependencies of e.
procedure Arrive(s: sw_t; p: port_t; v: vl_t; e: epoch_t; o: port_t);
var slot: slot_t;
begin
  if e != InEpoch(s, p, v) then
    error "packet routed by two functions";
  endif;
  if e = current[s] then slot := CUR; else slot := NXT; endif;
  if PortDead(s, o) then
    if slot != CUR then error "new packet routed to a dead link"; endif;
    inflight := inflight - 1;
    ReturnCredit(s, p, v);
  else
    if Buffered(s, p, v) >= CAP then error "input buffer overrun"; endif;
    voq[s][p][v][o][slot] := voq[s][p][v][o][slot] + 1;
  endif;
end;

-- A packet of function e leaves on output channel (s, o, v), and x is its
-- output at the next switch when links have no latency.
procedure Depart(s: sw_t; o: port_t; v: vl_t; e: epoch_t; x: port_t);
begin
  if o = 0 then
    if e != nic_rx_epoch[s][v] then
      error "old and new packets out of order on a channel";
    endif;
    inflight := inflight - 1;
  else
    alias l: lane[s][o][v] do
      if l.credit = 0 then error "packet sent without credit"; endif;
      l.credit := l.credit - 1;
      if LATENCY = 0 then
        Arrive(PeerSw(s, o), PeerPort(o), v, e, x);
      elsif l.tok then
        if e != l.tok_epoch then error "old packet behind the token"; endif;
        l.post := l.post + 1;
      else
        if l.pre != 0 & e != l.pre_epoch then
          error "new packet ahead of the token";
        endif;
        l.pre := l.pre + 1;
        l.pre_epoch := e;
      endif;
    end;
  endif;
end;

procedure LoseLink(s: sw_t; p: port_t);
begin
  for v: vl_t do
    inflight := inflight - lane[s][p][v].pre - lane[s][p][v].post;
    undefine lane[s][p][v];
  endfor;
  starts[s][p] := 0;
  undefine start_epoch[s][p];
end;

function Counted(): 0..NSW*NPORT*NVL*CAP*2;
var n: 0..NSW*NPORT*NVL*CAP*2;
begin
  n := 0;
  for s: sw_t do
    for p: port_t do
      for v: vl_t do
        n := n + Buffered(s, p, v);
        if p != 0 & !PortDead(s, p) then
          n := n + lane[s][p][v].pre + lane[s][p][v].post;
        endif;
      endfor;
    endfor;
  endfor;
  return n;
end;

-- scenario state
function AllIdle(): boolean;
begin
  for s: sw_t do
    if active[s] then return false; endif;
  endfor;
  return true;
end;

procedure Init();
begin
  undefine start_pending;
  undefine tok;
  undefine sent;
  undefine start_epoch;
  undefine lane;
  inflight := 0;
  link_dead := false;
  for s: sw_t do
    active[s] := false;
    current[s] := 0;
    nic_current[s] := 0;
    for v: vl_t do
      nic_tok_credit[s][v] := true;
      nic_rx_epoch[s][v] := 0;
    endfor;
    for p: port_t do
      starts[s][p] := 0;
      for v: vl_t do
        for o: port_t do
          voq[s][p][v][o][CUR] := 0;
          voq[s][p][v][o][NXT] := 0;
        endfor;
        if p != 0 then
          lane[s][p][v].pre := 0;
          lane[s][p][v].tok := false;
          lane[s][p][v].post := 0;
          lane[s][p][v].credit := CAP;
          lane[s][p][v].tok_credit := true;
          lane[s][p][v].stale := false;
        endif;
      endfor;
    endfor;
  endfor;
  for e: epoch_t do
    for s: sw_t do
      for o: port_t do
        for i: port_t do
          dep[e][s][o][i] := Depends(e, s, i, o);
        endfor;
      endfor;
    endfor;
  endfor;
end;

startstate "idle"
  Init();
  stale_left := STALE != 0;
end;

-- firmware and faults
-- Firmware starts switch 0 only. The other switches see the same start
-- tokens that any first switch would send. After link 0-2 has failed, only
-- the function of epoch 1 avoids it.
rule "firmware start"
  AllIdle() & (!link_dead | current[0] = 0)
==>
  Activate(0);
end;

rule "link fails"
  TOPO = 3 & FAIL != 0 & !link_dead
  & forall s: sw_t do current[s] = 0 end
==>
  link_dead := true;
  LoseLink(DEADA, PortTo(DEADA, DEADB));
  LoseLink(DEADB, PortTo(DEADB, DEADA));
end;

rule "link repaired"
  link_dead & AllIdle() & inflight = 0
  & forall s: sw_t do current[s] = 1 end
==>
  Init();
end;

-- NIC side
ruleset n: sw_t; v: vl_t; o: port_t do
  rule "NIC injects"
    inflight < NPKT & Buffered(n, 0, v) < CAP & dep[nic_current[n]][n][o][0]
  ==>
  begin
    inflight := inflight + 1;
    Arrive(n, 0, v, nic_current[n], o);
  end;
end;

-- links
ruleset s: sw_t do
  rule "start tokens sent"
    active[s] & start_pending[s]
  ==>
  begin
    for q: port_t do
      if q = 0 then
        NicReceiveStart(s, Next(current[s]));
      elsif LATENCY = 0 & !PortDead(s, q) then
        SwitchReceiveStart(PeerSw(s, q), Next(current[s]));
      elsif !PortDead(s, q) then
        assert starts[s][q] < 2 "start tokens pile up on a link";
        if starts[s][q] = 0 then start_epoch[s][q] := Next(current[s]); endif;
        starts[s][q] := starts[s][q] + 1;
      endif;
    endfor;
    start_pending[s] := false;
  end;
end;

ruleset s: sw_t; p: port_t do
  rule "link delivers a start token"
    p != 0 & starts[s][p] > 0
  ==>
  var e: epoch_t;
  begin
    e := start_epoch[s][p];
    starts[s][p] := starts[s][p] - 1;
    if starts[s][p] = 0 then
      undefine start_epoch[s][p];
    else
      start_epoch[s][p] := Next(e);
    endif;
    SwitchReceiveStart(PeerSw(s, p), e);
  end;
end;

-- The token waits behind any start token on its port, as on the real link.
-- Packets are not ordered against start tokens, which only adds orders.
ruleset s: sw_t; p: port_t; v: vl_t do
  rule "link delivers a token"
    p != 0 & !PortDead(s, p) & lane[s][p][v].tok & lane[s][p][v].pre = 0
    & starts[s][p] = 0
  ==>
  begin
    alias l: lane[s][p][v] do
      SwitchReceiveToken(PeerSw(s, p), PeerPort(p), v, l.tok_epoch);
      l.tok := false;
      l.pre := l.post;
      if l.post != 0 then l.pre_epoch := l.tok_epoch; endif;
      l.post := 0;
      undefine l.tok_epoch;
    end;
  end;

  -- The output channel's token leaves after the start tokens of the switch,
  -- and without latency it must not pass the start token on the link. It
  -- waits for its token credit, which a stale token may hold.
  rule "output token sent"
    active[s] & !Sent(s, p, v) & MaskDone(s, p, v)
    & (!start_pending[s] | MUTANT = 1)
    & (LATENCY != 0 | p = 0 | starts[s][p] = 0)
    & (p = 0 | lane[s][p][v].tok_credit)
  ==>
  begin
    sent[s][p][v] := true;
    if p = 0 then
      nic_rx_epoch[s][v] := Next(nic_rx_epoch[s][v]);
      if nic_rx_epoch[s][v] != Next(current[s]) then
        error "reconfiguration token not expected at NIC";
      endif;
      if nic_current[s] != nic_rx_epoch[s][v] then
        error "reconfiguration token ahead of start token at NIC";
      endif;
    else
      alias l: lane[s][p][v] do
        if !l.tok_credit then error "token sent without token credit"; endif;
        if l.tok then error "second token on one link"; endif;
        if l.pre != 0 & l.pre_epoch != current[s] then
          error "token behind packets of another function";
        endif;
        l.tok_credit := false;
        if LATENCY = 0 then
          SwitchReceiveToken(PeerSw(s, p), PeerPort(p), v, Next(current[s]));
        else
          l.tok := true;
          l.tok_epoch := Next(current[s]);
        endif;
      end;
    endif;
  end;
end;

-- A token of a wrong epoch takes the sender's token credit like any other.
-- The receiver counts it and drops it without touching its input channel,
-- and returns the credit at once. It is sent only out of port 1 of switch
-- DEADB, which is on the link that may fail in the triangle, to keep the
-- runs within their time.
ruleset s: sw_t; p: port_t; v: vl_t do
  rule "stale token sent"
    s = DEADB & p = 1 & !PortDead(s, p) & stale_left & lane[s][p][v].tok_credit
  ==>
  begin
    lane[s][p][v].tok_credit := false;
    lane[s][p][v].stale := true;
    stale_left := false;
  end;

  rule "link delivers a stale token"
    p != 0 & !PortDead(s, p) & lane[s][p][v].stale
  ==>
  begin
    lane[s][p][v].stale := false;
    if MUTANT != 6 then
      ReturnTokenCredit(PeerSw(s, p), PeerPort(p), v);
    endif;
  end;
end;

-- The packet routed into output o reaches the next switch and is queued
-- for output x there.
ruleset s: sw_t; p: port_t; v: vl_t; x: port_t do
  rule "link delivers a packet"
    p != 0 & !PortDead(s, p) & lane[s][p][v].pre > 0
    & dep[InEpoch(PeerSw(s, p), PeerPort(p), v)][PeerSw(s, p)][x][PeerPort(p)]
  ==>
  var e: epoch_t;
  begin
    alias l: lane[s][p][v] do
      e := l.pre_epoch;
      l.pre := l.pre - 1;
      if l.pre = 0 then undefine l.pre_epoch; endif;
    end;
    Arrive(PeerSw(s, p), PeerPort(p), v, e, x);
  end;
end;

-- Every VOQ is a FIFO, and the head of any VOQ may leave, so new packets
-- can pass old packets of the same channel that wait for another output.
function HeadEpoch(s: sw_t; i: port_t; v: vl_t; o: port_t): epoch_t;
begin
  if voq[s][i][v][o][CUR] > 0 then return current[s]; endif;
  return Next(current[s]);
end;

function NextHopOk(s: sw_t; i: port_t; v: vl_t; o: port_t; x: port_t): boolean;
begin
  if LATENCY != 0 | o = 0 | PortDead(s, o) then return x = 0; endif;
  return dep[HeadEpoch(s, i, v, o)][PeerSw(s, o)][x][PeerPort(o)];
end;

ruleset s: sw_t; i: port_t; v: vl_t; o: port_t; x: port_t do
  rule "packet forwarded"
    (voq[s][i][v][o][CUR] > 0
     | (voq[s][i][v][o][NXT] > 0 & (Sent(s, o, v) | PortDead(s, o) | MUTANT = 5)))
    & (o = 0 | PortDead(s, o) | lane[s][o][v].credit > 0)
    & NextHopOk(s, i, v, o, x)
  ==>
  var slot: slot_t; e: epoch_t;
  begin
    if voq[s][i][v][o][CUR] > 0 then
      slot := CUR;
      e := current[s];
    else
      slot := NXT;
      e := Next(current[s]);
    endif;
    voq[s][i][v][o][slot] := voq[s][i][v][o][slot] - 1;
    ReturnCredit(s, i, v);
    if PortDead(s, o) then
      if slot != CUR then error "new packet queued for a dead link"; endif;
      inflight := inflight - 1;
    else
      Depart(s, o, v, e, x);
    endif;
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

-- checks
invariant "only an ACTIVE switch queues packets of the next function"
  forall s: sw_t do forall p: port_t do forall v: vl_t do forall o: port_t do
    !active[s] -> voq[s][p][v][o][NXT] = 0
  end end end end;

invariant "data credits conserved"
  forall s: sw_t do forall p: port_t do forall v: vl_t do
    (p != 0 & !PortDead(s, p)) ->
      lane[s][p][v].credit + lane[s][p][v].pre + lane[s][p][v].post
      + Buffered(PeerSw(s, p), PeerPort(p), v) = CAP
  end end end;

invariant "token credits conserved"
  forall s: sw_t do forall p: port_t do forall v: vl_t do
    (p != 0 & !PortDead(s, p)) ->
      ((lane[s][p][v].tok_credit ? 1 : 0) + (lane[s][p][v].tok ? 1 : 0)
       + (lane[s][p][v].stale ? 1 : 0)
       + ((active[PeerSw(s, p)]
           & tok[PeerSw(s, p)][PeerPort(p)][v] = DRAINING) ? 1 : 0)) = 1
  end end end;

invariant "packets in flight counted"
  inflight = Counted();

liveness "every reconfiguration completes"
  forall s: sw_t do !active[s] end;

liveness "the network drains"
  inflight = 0;
