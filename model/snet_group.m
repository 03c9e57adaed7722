-- ============================================================================
-- snet_group.m
-- Group replay protocol, two members and one destination
-- ============================================================================

-- ============================================================================
-- Sizes and rule switches
-- ============================================================================

const
  NumMembers    : 2;
  NumGrp        : 2;      -- group requests issued by the group channel
  NumDst        : 2;      -- requests to member 0 on its own channel
  DestStream    : false;  -- false leaves member 0's own channel idle
  GrpDepth      : 2;      -- group window
  DstDepth      : 1;      -- destination window
  SeqMod        : 16;
  DupLow        : 8;      -- d in DupLow..SeqMod-1 is a duplicate
  AttemptLimit  : 2;
  LinkDepth     : 1;      -- packets in flight per link
  QueueDepth    : 2;      -- endpoint NACK slots
  OtherRuns     : 1;      -- sessions of groups outside the model
  AllJumps      : false;  -- false: other groups use 1, 2, 7, 8, 14 or 15 seqs
  GrpFirst      : 0;      -- group seq of the host at the start
  CheckProgress : false;  -- true adds the progress check
  PowerLosses   : 0;
  OwnTraffic    : 0;      -- extra STATUS or NACK from a member's own stream

  -- Rule decisions. The first two fail when set to false.
  SyncedOnly    : true;   -- a reset endpoint takes requests only after its (G)SYNC
  RingDrain     : true;   -- no (G)SYNC until the ring has drained of old packets
  ExactCount    : true;   -- a member is counted only at exactly GSYNC seq + 1
  NackCounts    : true;   -- a NACK can start a member's count and retire GSYNC
  OneMember     : true;   -- the group channel sends masks of one member

-- ============================================================================
-- Types
-- ============================================================================

type
  SeqT     : 0..SeqMod-1;
  MemberT  : 0..NumMembers-1;
  MaskT    : array [MemberT] of boolean;
  GrpIdx   : 0..NumGrp-1;
  GrpCount : 0..NumGrp;
  DstIdx   : 0..NumDst-1;
  DstCount : 0..NumDst;
  ReqIdx   : 0..NumGrp+NumDst-1;
  AttT     : 0..AttemptLimit;
  GWinIdx  : 0..GrpDepth-1;
  GWinCnt  : 0..GrpDepth;
  DWinIdx  : 0..DstDepth-1;
  DWinCnt  : 0..DstDepth;
  LinkIdx  : 0..LinkDepth-1;
  LinkCnt  : 0..LinkDepth;
  QCnt     : 0..QueueDepth;

  OpT  : enum { OP_WRITE, OP_SYNC, OP_GWRITE, OP_GSYNC, OP_STATUS, OP_NACK };
  CplT : enum { CPL_NONE, CPL_OK, CPL_LINK_ERROR };

  PacketT : record
    op   : OpT;
    seq  : SeqT;      -- request seq, or the destination acknowledgement
    gack : SeqT;      -- group acknowledgement of STATUS and NACK
    mask : MaskT;     -- group requests
    idx  : ReqIdx;    -- ghost: request number of WRITE and GWRITE
    old  : boolean;   -- ghost: on the ring at a failure or power loss
  end;

  GEntryT : record
    op    : OpT;
    seq   : SeqT;
    idx   : ReqIdx;
    att   : AttT;
    mask  : MaskT;
    acked : MaskT;
  end;

  DEntryT : record
    op  : OpT;
    seq : SeqT;
    idx : ReqIdx;
    att : AttT;
  end;

  LinkT : record
    slot  : array [LinkIdx] of PacketT;
    count : LinkCnt;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- host, group window
  gwin       : array [GWinIdx] of GEntryT;
  gwin_count : GWinCnt;
  gresend    : GWinCnt;
  gnext_seq  : SeqT;
  gsync_seq  : SeqT;       -- seq of the last GSYNC sent
  synced     : MaskT;      -- synchronized mask
  counted    : MaskT;
  gsync_fail : boolean;
  offered    : boolean;    -- the group channel shows a command
  offer      : MaskT;
  gissued    : GrpCount;
  gcompleted : GrpCount;
  other_runs : 0..OtherRuns;

  -- host, window of destination 0
  dwin       : array [DWinIdx] of DEntryT;
  dwin_count : DWinCnt;
  dresend    : DWinCnt;
  dnext_seq  : SeqT;
  dsync_need : boolean;
  dsync_fail : boolean;
  dissued    : DstCount;
  dcompleted : DstCount;

  -- links: host to node 0, node 0 to node 1, each member to the host
  fwd0 : LinkT;
  fwd1 : LinkT;
  rev  : array [MemberT] of LinkT;

  -- endpoints
  expected    : array [MemberT] of SeqT;
  gexpected   : array [MemberT] of SeqT;
  dst_synced  : array [MemberT] of boolean;
  grp_synced  : array [MemberT] of boolean;
  nack_count  : array [MemberT] of QCnt;
  status_wait : array [MemberT] of boolean;
  power_lost  : 0..PowerLosses;
  drain       : 0..2;       -- requests, then responses, from before an event
  ddrain      : boolean;    -- the event was a power loss of member 0
  own_traffic : 0..OwnTraffic;

  -- ghost
  gmask    : array [GrpIdx] of MaskT;
  gapplied : array [MemberT] of array [GrpIdx] of boolean;
  gresult  : array [GrpIdx] of CplT;
  dapplied : array [DstIdx] of boolean;
  dresult  : array [DstIdx] of CplT;

-- ============================================================================
-- Helpers
-- ============================================================================

function seq_dist(a : SeqT; b : SeqT) : SeqT;
begin
  return (a + SeqMod - b) % SeqMod;
end;

function mask_within(m : MaskT; outer : MaskT) : boolean;
begin
  return forall d : MemberT do (m[d] -> outer[d]) endforall;
end;

procedure link_push(var l : LinkT; p : PacketT);
begin
  assert l.count < LinkDepth "link overflow";
  l.slot[l.count] := p;
  l.count := l.count + 1;
end;

procedure link_pop(var l : LinkT);
begin
  for i : LinkIdx do
    if i < LinkDepth - 1 then
      l.slot[i] := l.slot[i + 1];
    endif;
  endfor;
  undefine l.slot[LinkDepth - 1];
  l.count := l.count - 1;
end;

function quiet() : boolean;
begin
  return fwd0.count = 0 & fwd1.count = 0 &
         (forall d : MemberT do
            rev[d].count = 0 & nack_count[d] = 0 & !status_wait[d]
          endforall);
end;

procedure mark_old(var l : LinkT);
begin
  for i : LinkIdx do
    if i < l.count then
      l.slot[i].old := true;
    endif;
  endfor;
end;

function has_old(l : LinkT) : boolean;
begin
  return exists i : LinkIdx do i < l.count & l.slot[i].old endexists;
end;

procedure start_drain();
begin
  mark_old(fwd0);
  mark_old(fwd1);
  drain := 1;
end;

-- ============================================================================
-- Host, group window
-- ============================================================================

procedure gsend(k : GWinIdx);
var p : PacketT;
begin
  undefine p;
  p.op := gwin[k].op;
  p.seq := gwin[k].seq;
  p.mask := gwin[k].mask;
  p.old := false;
  if gwin[k].op = OP_GWRITE then
    p.idx := gwin[k].idx;
  endif;
  link_push(fwd0, p);
  if gwin[k].att < AttemptLimit then
    gwin[k].att := gwin[k].att + 1;
  endif;
end;

procedure gcomplete_oldest(code : CplT);
var i : GrpIdx;
begin
  if gwin[0].op = OP_GWRITE then
    i := gwin[0].idx;
    assert i = gcompleted "group completion out of order";
    assert gresult[i] = CPL_NONE "group request completed twice";
    if code = CPL_OK then
      for d : MemberT do
        assert (gmask[i][d] -> gapplied[d][i]) "group write completed before every member applied it";
      endfor;
    endif;
    gresult[i] := code;
    gcompleted := gcompleted + 1;
  endif;
  for k : GWinIdx do
    if k < GrpDepth - 1 then
      gwin[k] := gwin[k + 1];
    endif;
  endfor;
  undefine gwin[GrpDepth - 1];
  gwin_count := gwin_count - 1;
  if gresend > 0 then
    gresend := gresend - 1;
  endif;
end;

-- Group failure, from the attempt limit or a member's power loss
procedure gfail_all(on_limit : boolean);
begin
  if gwin_count > 0 & on_limit then
    if gwin[0].op = OP_GSYNC then
      gsync_fail := true;
    endif;
  endif;
  while gwin_count > 0 do
    gcomplete_oldest(CPL_LINK_ERROR);
  endwhile;
  gresend := 0;
  for d : MemberT do
    synced[d] := false;
    counted[d] := false;
  endfor;
  if RingDrain then
    start_drain();
  endif;
end;

procedure grewind(n : GWinCnt);
begin
  if n < gwin_count then
    gresend := n;
  endif;
end;

procedure gretire();
begin
  while gwin_count > 0 &
        (forall d : MemberT do (gwin[0].mask[d] -> gwin[0].acked[d]) endforall) do
    gcomplete_oldest(CPL_OK);
  endwhile;
end;

-- Group acknowledgement ga from member d
procedure group_ack(d : MemberT; ga : SeqT; is_status : boolean);
var n : SeqT;
begin
  if !counted[d] & synced[d] then
    if !ExactCount | ga = (gsync_seq + 1) % SeqMod then
      if is_status | NackCounts then
        counted[d] := true;
      endif;
    endif;
  endif;
  if counted[d] & gwin_count > 0 then
    n := seq_dist(ga, gwin[0].seq);
    if n <= gwin_count then
      for k : GWinIdx do
        if k < n & gwin[k].mask[d] & (is_status | gwin[k].op = OP_GSYNC) then
          gwin[k].acked[d] := true;
        endif;
      endfor;
    endif;
  endif;
  gretire();
end;

procedure group_nack(d : MemberT; ga : SeqT);
var n : SeqT;
begin
  if gwin_count > 0 then
    if counted[d] then
      n := seq_dist(ga, gwin[0].seq);
      if n <= gwin_count then
        grewind(n);
      else
        grewind(0);
      endif;
    elsif gwin[0].op = OP_GSYNC & gwin[0].mask[d] then
      grewind(0);
    endif;
  endif;
end;

-- ============================================================================
-- Host, destination window
-- ============================================================================

procedure dsend(k : DWinIdx);
var p : PacketT;
begin
  undefine p;
  p.op := dwin[k].op;
  p.seq := dwin[k].seq;
  p.old := false;
  if dwin[k].op = OP_WRITE then
    p.idx := dwin[k].idx;
  endif;
  link_push(fwd0, p);
  if dwin[k].att < AttemptLimit then
    dwin[k].att := dwin[k].att + 1;
  endif;
end;

procedure dcomplete_oldest(code : CplT);
var i : DstIdx;
begin
  if dwin[0].op = OP_WRITE then
    i := dwin[0].idx;
    assert i = dcompleted "completion out of order";
    assert dresult[i] = CPL_NONE "request completed twice";
    if code = CPL_OK then
      assert dapplied[i] "request completed but never applied";
    endif;
    dresult[i] := code;
    dcompleted := dcompleted + 1;
  endif;
  for k : DWinIdx do
    if k < DstDepth - 1 then
      dwin[k] := dwin[k + 1];
    endif;
  endfor;
  undefine dwin[DstDepth - 1];
  dwin_count := dwin_count - 1;
  if dresend > 0 then
    dresend := dresend - 1;
  endif;
end;

procedure dfail_all(on_limit : boolean);
begin
  if dwin_count > 0 & on_limit then
    if dwin[0].op = OP_SYNC then
      dsync_fail := true;
    endif;
  endif;
  while dwin_count > 0 do
    dcomplete_oldest(CPL_LINK_ERROR);
  endwhile;
  dresend := 0;
  dsync_need := true;
end;

procedure drewind(n : DWinCnt);
begin
  if n < dwin_count then
    dresend := n;
  endif;
end;

procedure dest_ack(a : SeqT);
var n : SeqT;
begin
  if dwin_count > 0 then
    n := seq_dist(a, dwin[0].seq);
    while n > 0 & n <= dwin_count do
      dcomplete_oldest(CPL_OK);
      n := n - 1;
    endwhile;
  endif;
end;

procedure dest_nack(a : SeqT);
var n : SeqT;
begin
  if dwin_count > 0 then
    n := seq_dist(a, dwin[0].seq);
    if n <= dwin_count then
      drewind(n);
    else
      drewind(0);
    endif;
  endif;
end;

-- ============================================================================
-- Host rules
-- ============================================================================

-- The channel holds its command beat, and so its mask, until it is taken
ruleset m0 : boolean; m1 : boolean do
  rule "group channel offers a request"
    (m0 | m1) & (OneMember | (m0 & m1)) &
    gissued < NumGrp & !offered
  ==>
  begin
    offer[0] := m0;
    offer[1] := m1;
    offered := true;
  endrule;
endruleset;

rule "host sends group request"
  offered & !gsync_fail &
  mask_within(offer, synced) &
  gwin_count < GrpDepth & gresend = gwin_count &
  !(gwin_count > 0 & gwin[0].op = OP_GSYNC) &
  fwd0.count < LinkDepth
==>
begin
  gwin[gwin_count].op := OP_GWRITE;
  gwin[gwin_count].seq := gnext_seq;
  gwin[gwin_count].idx := gissued;
  gwin[gwin_count].att := 0;
  gwin[gwin_count].mask := offer;
  gwin[gwin_count].acked[0] := false;
  gwin[gwin_count].acked[1] := false;
  gmask[gissued] := offer;
  gsend(gwin_count);
  gwin_count := gwin_count + 1;
  gresend := gwin_count;
  gnext_seq := (gnext_seq + 1) % SeqMod;
  gissued := gissued + 1;
  synced := offer;
  offered := false;
  undefine offer;
endrule;

rule "host sends GSYNC"
  offered & !gsync_fail &
  !mask_within(offer, synced) & drain = 0 &
  gwin_count = 0 & fwd0.count < LinkDepth
==>
begin
  gwin[0].op := OP_GSYNC;
  gwin[0].seq := gnext_seq;
  undefine gwin[0].idx;
  gwin[0].att := 0;
  gwin[0].mask := offer;
  gwin[0].acked[0] := false;
  gwin[0].acked[1] := false;
  gsend(0);
  gwin_count := 1;
  gresend := 1;
  gsync_seq := gnext_seq;
  gnext_seq := (gnext_seq + 1) % SeqMod;
  synced := offer;
  counted[0] := false;
  counted[1] := false;
endrule;

rule "host fails a group request behind a failed GSYNC"
  offered & gsync_fail & gwin_count = 0
==>
begin
  assert gissued = gcompleted "failed group request overtakes a completion";
  gmask[gissued] := offer;
  gresult[gissued] := CPL_LINK_ERROR;
  gissued := gissued + 1;
  gcompleted := gcompleted + 1;
  gsync_fail := false;
  offered := false;
  undefine offer;
endrule;

rule "host resends group entry"
  gresend < gwin_count & fwd0.count < LinkDepth
==>
begin
  if gwin[gresend].att >= AttemptLimit then
    gfail_all(true);
  else
    gsend(gresend);
    gresend := gresend + 1;
  endif;
endrule;

-- Timeouts are longer than any round trip, so they fire only when
-- nothing is left in flight.
rule "host group timeout"
  gwin_count > 0 & gresend = gwin_count & quiet()
==>
begin
  grewind(0);
endrule;

-- Sessions of groups outside the model move the shared space and
-- synchronize other members.
ruleset k : 1..SeqMod-1 do
  rule "other groups use the shared space"
    other_runs < OtherRuns & gwin_count = 0 & !gsync_fail & drain = 0 &
    (AllJumps | k <= 2 | k = 7 | k = 8 | k >= SeqMod - 2)
  ==>
  begin
    gnext_seq := (gnext_seq + k) % SeqMod;
    gsync_seq := (gnext_seq + SeqMod - 1) % SeqMod;
    for d : MemberT do
      synced[d] := false;
      counted[d] := false;
    endfor;
    other_runs := other_runs + 1;
  endrule;
endruleset;

rule "host sends destination request"
  dissued < NumDst & !dsync_need &
  dwin_count < DstDepth & dresend = dwin_count &
  !(dwin_count > 0 & dwin[0].op = OP_SYNC) &
  fwd0.count < LinkDepth
==>
begin
  dwin[dwin_count].op := OP_WRITE;
  dwin[dwin_count].seq := dnext_seq;
  dwin[dwin_count].idx := dissued;
  dwin[dwin_count].att := 0;
  dsend(dwin_count);
  dwin_count := dwin_count + 1;
  dresend := dwin_count;
  dnext_seq := (dnext_seq + 1) % SeqMod;
  dissued := dissued + 1;
endrule;

rule "host sends SYNC"
  dissued < NumDst & dsync_need & !dsync_fail & dwin_count = 0 &
  !ddrain & fwd0.count < LinkDepth
==>
begin
  dwin[0].op := OP_SYNC;
  dwin[0].seq := dnext_seq;
  undefine dwin[0].idx;
  dwin[0].att := 0;
  dsend(0);
  dwin_count := 1;
  dresend := 1;
  dnext_seq := (dnext_seq + 1) % SeqMod;
  dsync_need := false;
endrule;

rule "host fails a request behind a failed SYNC"
  dissued < NumDst & dsync_need & dsync_fail & dwin_count = 0
==>
begin
  assert dissued = dcompleted "failed request overtakes a completion";
  dresult[dissued] := CPL_LINK_ERROR;
  dissued := dissued + 1;
  dcompleted := dcompleted + 1;
  dsync_fail := false;
endrule;

rule "host resends destination entry"
  dresend < dwin_count & fwd0.count < LinkDepth
==>
begin
  if dwin[dresend].att >= AttemptLimit then
    dfail_all(true);
  else
    dsend(dresend);
    dresend := dresend + 1;
  endif;
endrule;

rule "host destination timeout"
  dwin_count > 0 & dresend = dwin_count & quiet()
==>
begin
  drewind(0);
endrule;

-- A response with a bad CRC is dropped by the host, so corruption and
-- loss are one rule.
ruleset d : MemberT; lost : boolean do
  rule "host receives response"
    rev[d].count > 0
  ==>
  var p : PacketT;
  begin
    p := rev[d].slot[0];
    link_pop(rev[d]);
    if !lost then
      switch p.op
      case OP_STATUS:
        if d = 0 then
          dest_ack(p.seq);
        endif;
        group_ack(d, p.gack, true);
      case OP_NACK:
        if d = 0 then
          dest_nack(p.seq);
        endif;
        group_ack(d, p.gack, false);
        group_nack(d, p.gack);
      else
        error "host got a request on a return link";
      endswitch;
    endif;
  endrule;
endruleset;

-- ============================================================================
-- Member power loss
-- ============================================================================

-- The node delivers nothing while the synchronized power is low and the
-- endpoint leaves reset two cycles after it rises, so a glitch is one
-- step. Packets on the ring survive it.
ruleset d : MemberT do
  rule "member loses power"
    power_lost < PowerLosses
  ==>
  var hit : boolean;
  begin
    expected[d] := 0;
    gexpected[d] := 0;
    dst_synced[d] := false;
    grp_synced[d] := false;
    nack_count[d] := 0;
    status_wait[d] := false;
    power_lost := power_lost + 1;
    if RingDrain then
      start_drain();
      ddrain := ddrain | d = 0;
    endif;

    if d = 0 then
      dfail_all(false);
    endif;

    hit := false;
    for k : GWinIdx do
      if k < gwin_count then
        if gwin[k].mask[d] then
          hit := true;
        endif;
      endif;
    endfor;
    if hit then
      gfail_all(false);
    else
      synced[d] := false;
      counted[d] := false;
    endif;
  endrule;
endruleset;

-- The host counts response_timeout cycles from the failure or power
-- loss. That is longer than a round trip, so every request sent before
-- it has arrived and every response sent before that has returned.
rule "old requests have arrived"
  drain = 1 & !has_old(fwd0) & !has_old(fwd1)
==>
begin
  mark_old(rev[0]);
  mark_old(rev[1]);
  drain := 2;
endrule;

rule "old responses have returned"
  drain = 2 & !has_old(rev[0]) & !has_old(rev[1])
==>
begin
  drain := 0;
  ddrain := false;
endrule;

-- ============================================================================
-- Endpoints
-- ============================================================================

procedure apply_group(d : MemberT; i : GrpIdx);
begin
  assert gmask[i][d] "group write applied by a member outside its mask";
  assert !gapplied[d][i] "group write applied twice";
  for j : GrpIdx do
    if j < i & gmask[j][d] then
      assert gapplied[d][j] | gresult[j] = CPL_LINK_ERROR "group write applied past a lost one";
    endif;
    if j > i then
      assert !gapplied[d][j] "group write applied out of order";
    endif;
  endfor;
  gapplied[d][i] := true;
end;

procedure apply_dest(i : DstIdx);
begin
  assert !dapplied[i] "request applied twice";
  for j : DstIdx do
    if j < i then
      assert dapplied[j] | dresult[j] = CPL_LINK_ERROR "request applied past a lost one";
    endif;
    if j > i then
      assert !dapplied[j] "request applied out of order";
    endif;
  endfor;
  dapplied[i] := true;
end;

procedure receive(d : MemberT; p : PacketT; corrupt : boolean);
var dist : SeqT;
begin
  if corrupt then
    -- A full queue drops the request with no state change
    if nack_count[d] < QueueDepth then
      nack_count[d] := nack_count[d] + 1;
    endif;
  else
    switch p.op
    case OP_SYNC:
      expected[d] := (p.seq + 1) % SeqMod;
      dst_synced[d] := true;
      status_wait[d] := true;
    case OP_GSYNC:
      gexpected[d] := (p.seq + 1) % SeqMod;
      grp_synced[d] := true;
      status_wait[d] := true;
    case OP_WRITE:
      dist := seq_dist(p.seq, expected[d]);
      if SyncedOnly & !dst_synced[d] then
      elsif dist = 0 then
        apply_dest(p.idx);
        expected[d] := (expected[d] + 1) % SeqMod;
        status_wait[d] := true;
      elsif dist >= DupLow then
        status_wait[d] := true;
      endif;
    case OP_GWRITE:
      dist := seq_dist(p.seq, gexpected[d]);
      if SyncedOnly & !grp_synced[d] then
      elsif dist = 0 then
        apply_group(d, p.idx);
        gexpected[d] := (gexpected[d] + 1) % SeqMod;
        status_wait[d] := true;
      elsif dist >= DupLow then
        status_wait[d] := true;
      endif;
    else
      error "endpoint got a response";
    endswitch;
  endif;
end;

-- Node 0 delivers its own packets and passes group packets for node 1
ruleset corrupt : boolean do
  rule "node 0 takes a packet"
    fwd0.count > 0 &
    !((fwd0.slot[0].op = OP_GWRITE | fwd0.slot[0].op = OP_GSYNC) &
      fwd0.slot[0].mask[1] & fwd1.count >= LinkDepth)
  ==>
  var p : PacketT;
  begin
    p := fwd0.slot[0];
    link_pop(fwd0);
    if p.op = OP_GWRITE | p.op = OP_GSYNC then
      if p.mask[0] then
        receive(0, p, corrupt);
      endif;
      if p.mask[1] then
        link_push(fwd1, p);
      endif;
    else
      receive(0, p, corrupt);
    endif;
  endrule;

  rule "node 1 takes a packet"
    fwd1.count > 0
  ==>
  var p : PacketT;
  begin
    p := fwd1.slot[0];
    link_pop(fwd1);
    receive(1, p, corrupt);
  endrule;
endruleset;

rule "link into node 0 loses a packet"
  fwd0.count > 0
==>
begin
  link_pop(fwd0);
endrule;

rule "link into node 1 loses a packet"
  fwd1.count > 0
==>
begin
  link_pop(fwd1);
endrule;

-- Both acknowledgements are taken as the header leaves
ruleset d : MemberT do
  rule "endpoint sends"
    (nack_count[d] > 0 | status_wait[d]) & rev[d].count < LinkDepth
  ==>
  var r : PacketT;
  begin
    undefine r;
    r.seq := expected[d];
    r.gack := gexpected[d];
    r.old := false;
    if nack_count[d] > 0 then
      r.op := OP_NACK;
      nack_count[d] := nack_count[d] - 1;
    else
      r.op := OP_STATUS;
      status_wait[d] := false;
    endif;
    link_push(rev[d], r);
  endrule;

  -- Status changes, polls and corrupted packets of the member's own
  -- stream give responses at any time.
  ruleset nack : boolean do
    rule "own stream of a member responds"
      own_traffic < OwnTraffic
    ==>
    begin
      if nack then
        if nack_count[d] < QueueDepth then
          nack_count[d] := nack_count[d] + 1;
        endif;
      else
        status_wait[d] := true;
      endif;
      own_traffic := own_traffic + 1;
    endrule;
  endruleset;
endruleset;

rule "all done"
  gcompleted = NumGrp & dcompleted = NumDst & quiet()
==>
begin
endrule;

-- ============================================================================
-- Start states
-- ============================================================================

-- The destination space starts at 0 after reset, or just below its wrap
ruleset first : 0..1 do
  startstate "reset"
  begin
    undefine gwin;
    undefine dwin;
    undefine fwd0;
    undefine fwd1;
    undefine rev;
    undefine gmask;
    gwin_count := 0;
    gresend := 0;
    gnext_seq := GrpFirst;
    gsync_seq := (GrpFirst + SeqMod - 1) % SeqMod;
    gsync_fail := false;
    offered := false;
    undefine offer;
    gissued := 0;
    gcompleted := 0;
    other_runs := 0;
    dwin_count := 0;
    dresend := 0;
    dnext_seq := first * (SeqMod - 1);
    dsync_need := true;
    dsync_fail := false;
    dissued := DestStream ? 0 : NumDst;
    dcompleted := DestStream ? 0 : NumDst;
    fwd0.count := 0;
    fwd1.count := 0;
    power_lost := 0;
    drain := 0;
    ddrain := false;
    own_traffic := 0;
    for d : MemberT do
      synced[d] := false;
      counted[d] := false;
      rev[d].count := 0;
      expected[d] := 0;
      gexpected[d] := 0;
      dst_synced[d] := false;
      grp_synced[d] := false;
      nack_count[d] := 0;
      status_wait[d] := false;
      for i : GrpIdx do
        gapplied[d][i] := false;
      endfor;
    endfor;
    for i : GrpIdx do
      gresult[i] := CPL_NONE;
    endfor;
    for i : DstIdx do
      dapplied[i] := false;
      dresult[i] := CPL_NONE;
    endfor;
  endstartstate;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "windows within bounds"
  gwin_count <= GrpDepth & gresend <= gwin_count &
  dwin_count <= DstDepth & dresend <= dwin_count;

invariant "GSYNC is alone in the group window"
  (gwin_count > 0 & gwin[0].op = OP_GSYNC) -> gwin_count = 1;

invariant "youngest group entry is within the synchronized mask"
  gwin_count > 0 -> mask_within(gwin[gwin_count - 1].mask, synced);

invariant "finished group writes were applied by every member"
  forall i : GrpIdx do
    forall d : MemberT do
      (gresult[i] = CPL_OK & gmask[i][d]) -> gapplied[d][i]
    endforall
  endforall;

liveness "every run can finish"
  !CheckProgress | (gcompleted = NumGrp & dcompleted = NumDst);
