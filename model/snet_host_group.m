-- ============================================================================
-- snet_host_group.m
-- Host pipeline with group window, per cycle, two members
-- ============================================================================

-- ============================================================================
-- Sizes and rule switches
-- ============================================================================

const
  NumMembers    : 2;
  NumGrp        : 2;      -- requests on the group channel
  NumDst        : 1;      -- requests on member 0's own channel
  GrpSlots      : 2;      -- group window
  DstSlots      : 1;      -- window of destination 0
  ReplayWords   : 2;      -- replay buffer of each window
  MaxLen        : 2;      -- longest group WRITE
  SeqMod        : 16;
  DupLow        : 8;      -- d in DupLow..SeqMod-1 is a duplicate
  AttemptLimit  : 2;
  LinkDepth     : 1;      -- packets in flight per link
  QueueDepth    : 2;      -- endpoint NACK slots
  Faults        : 0;      -- lost or corrupted packets in one run
  PowerLosses   : 0;
  GrpFirst      : 0;      -- group seq of the host at the start
  DstFirst      : 0;      -- destination seq of the host at the start
  ReplayFirst   : 0;      -- replay write pointer of the group window
  GrpReads      : false;  -- the group channel can offer a READ
  GrpBoth       : false;  -- every group request names both members
  PayloadGaps   : true;   -- a channel can hold valid low between payload beats
  RunGaps       : true;   -- the builder can leave the idle cycle after a trailer
  CheckProgress : true;   -- from every state every request can complete

  DWin          : 0;      -- window and channel of destination 0
  GWin          : 1;      -- group window and group channel

-- ============================================================================
-- Types
-- ============================================================================

type
  SeqT    : 0..SeqMod-1;
  MemberT : 0..NumMembers-1;
  MaskT   : array [MemberT] of boolean;
  WinT    : 0..1;
  SlotT   : 0..GrpSlots-1;
  CountT  : 0..GrpSlots;
  PtrT    : 0..ReplayWords-1;
  FreeT   : 0..ReplayWords;
  LenT    : 0..MaxLen;
  BeatT   : 0..MaxLen-1;
  AttT    : 0..AttemptLimit;
  ReqIdx  : 0..NumGrp+NumDst-1;
  ReqCnt  : 0..NumGrp+NumDst;
  LinkIdx : 0..LinkDepth-1;
  LinkCnt : 0..LinkDepth;
  QCnt    : 0..QueueDepth;
  SrcT    : 0..NumMembers;    -- NumMembers stands for no response

  OpT     : enum { OP_WRITE, OP_READ, OP_SYNC };
  PktOpT  : enum { P_WRITE, P_SYNC, P_GWRITE, P_GSYNC, P_STATUS, P_NACK };
  StateT  : enum { TX_IDLE, TX_HEADER, TX_PAYLOAD, TX_TRAILER };
  KindT   : enum { KIND_NEW, KIND_RESEND, KIND_SYNC };
  CplT    : enum { CPL_NONE, CPL_OK, CPL_LINK_ERROR };

  -- Ghost contents of one payload word
  WordT : record
    idx  : ReqIdx;
    beat : BeatT;
  end;

  PacketT : record
    op   : PktOpT;
    seq  : SeqT;      -- request seq, or the destination acknowledgement
    gack : SeqT;      -- group acknowledgement of STATUS and NACK
    mask : MaskT;     -- group requests
    idx  : ReqIdx;    -- ghost: request of WRITE and GWRITE
    good : boolean;   -- ghost: every payload word is that request's
    old  : array [WinT] of boolean;   -- ghost: on the ring at a quiet event
  end;

  LinkT : record
    slot  : array [LinkIdx] of PacketT;
    count : LinkCnt;
  end;

  SlotRecT : record
    op     : OpT;
    len    : LenT;
    ptr    : PtrT;
    att    : AttT;
    acked  : boolean;   -- destination window
    mask   : MaskT;     -- group window
    member : MaskT;     -- group window, members that acknowledged
    idx    : ReqIdx;    -- ghost
    silent : boolean;   -- ghost: allocated without a send
  end;

  WinRecT : record
    slot      : array [SlotT] of SlotRecT;
    live      : array [SlotT] of boolean;   -- group window
    head      : SeqT;
    tail      : SeqT;
    resend    : SeqT;
    wr_ptr    : PtrT;
    free      : FreeT;
    mem       : array [PtrT] of WordT;
    sync_need : boolean;
    sync_fail : boolean;
    flush_q   : boolean;
    counted   : MaskT;    -- group window
    sync_seq  : SeqT;     -- group window
  end;

  -- A channel holds its command beat until it is taken
  ChanRecT : record
    valid   : boolean;
    payload : boolean;   -- command taken, payload beats follow
    op      : OpT;
    len     : LenT;
    mask    : MaskT;
    idx     : ReqIdx;
  end;

  EpRecT : record
    expected    : SeqT;
    gexpected   : SeqT;
    dst_synced  : boolean;
    grp_synced  : boolean;
    nack_count  : QCnt;
    status_wait : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- host windows and group synchronization
  win        : array [WinT] of WinRecT;
  sync_mask  : MaskT;
  pwr        : MaskT;    -- synchronized power, changed by its own rules
  pwr_q      : MaskT;
  quiet_done : array [WinT] of boolean;

  -- builder
  state   : StateT;
  kind    : KindT;
  sel     : WinT;
  left    : LenT;
  beats   : LenT;
  rd_ptr  : PtrT;
  silent  : boolean;
  pkt     : PacketT;
  mask_q  : MaskT;
  chan_rr : WinT;
  dom_rr  : WinT;

  -- request channels, indexed as the windows
  chan    : array [WinT] of ChanRecT;
  offered : array [WinT] of ReqCnt;

  -- links: host to node 0, node 0 to node 1, each member to the host
  fwd0 : LinkT;
  fwd1 : LinkT;
  rev  : array [MemberT] of LinkT;

  -- endpoints
  ep          : array [MemberT] of EpRecT;
  power_lost  : 0..PowerLosses;
  faults      : 0..Faults;
  drain       : array [WinT] of 0..2;   -- requests, then responses, from before an event

  -- ghost
  gmask     : array [ReqIdx] of MaskT;
  gapplied  : array [MemberT] of array [ReqIdx] of boolean;
  dapplied  : array [ReqIdx] of boolean;
  result    : array [WinT] of array [ReqIdx] of CplT;
  completed : array [WinT] of ReqCnt;

-- ============================================================================
-- Helpers
-- ============================================================================

function depth(w : WinT) : CountT;
begin
  return (w = GWin) ? GrpSlots : DstSlots;
end;

function seq_dist(a : SeqT; b : SeqT) : SeqT;
begin
  return (a + SeqMod - b) % SeqMod;
end;

function win_count(w : WinT) : CountT;
begin
  return (win[w].tail + SeqMod - win[w].head) % SeqMod;
end;

-- Slot s holds an outstanding entry
function slot_in_use(w : WinT; s : SlotT) : boolean;
var dep : CountT;
begin
  dep := depth(w);
  return s < dep &
         (s + dep - win[w].head % dep) % dep < (win[w].tail + SeqMod - win[w].head) % SeqMod;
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

procedure mark_old(var l : LinkT; w : WinT);
begin
  for i : LinkIdx do
    if i < l.count then
      l.slot[i].old[w] := true;
    endif;
  endfor;
end;

function has_old(l : LinkT; w : WinT) : boolean;
begin
  return exists i : LinkIdx do i < l.count & l.slot[i].old[w] endexists;
end;

-- Nothing in flight. Timeouts are longer than any round trip, so they
-- fire only then.
function quiet() : boolean;
begin
  return fwd0.count = 0 & fwd1.count = 0 &
         (forall d : MemberT do
            rev[d].count = 0 & ep[d].nack_count = 0 & !ep[d].status_wait
          endforall);
end;

-- Members of the outstanding group entries, from the live flags
function members() : MaskT;
var m : MaskT;
begin
  for d : MemberT do
    m[d] := false;
    for s : SlotT do
      if win[GWin].live[s] then
        m[d] := m[d] | win[GWin].slot[s].mask[d];
      endif;
    endfor;
  endfor;
  return m;
end;

function flushing(w : WinT) : boolean;
var m : MaskT;
begin
  if w = DWin then
    return win[w].flush_q | !pwr[0];
  endif;
  m := members();
  return win[w].flush_q | exists d : MemberT do !pwr[d] & m[d] endexists;
end;

-- A timeout restarts a window that has entries and is not failing them
function timeout_ok(w : WinT) : boolean;
begin
  return win_count(w) > 0 & !flushing(w) & quiet();
end;

-- A channel shows its command beat except while its payload is taken
function chan_offer(c : WinT) : boolean;
begin
  return chan[c].valid & !(state = TX_PAYLOAD & kind != KIND_RESEND & sel = c);
end;

-- ============================================================================
-- Completions
-- ============================================================================

procedure complete(w : WinT; s : SlotT; link_error : boolean);
var i : ReqIdx;
begin
  if win[w].slot[s].op != OP_SYNC then
    i := win[w].slot[s].idx;
    assert i = completed[w] "completion out of order";
    assert result[w][i] = CPL_NONE "request completed twice";
    if link_error then
      assert faults > 0 | power_lost > 0 | win[w].slot[s].op = OP_READ
        "request failed on a ring without faults";
    else
      assert !win[w].slot[s].silent "request never sent completed without an error";
      if w = GWin then
        for d : MemberT do
          assert (gmask[i][d] -> gapplied[d][i])
            "group write completed before every member applied it";
        endfor;
      else
        assert dapplied[i] "request completed but never applied";
      endif;
    endif;
    result[w][i] := link_error ? CPL_LINK_ERROR : CPL_OK;
    completed[w] := completed[w] + 1;
  endif;
end;

-- ============================================================================
-- One clock cycle of the host
-- ============================================================================

-- Inputs that change nothing in a state are held at their first value
ruleset src : SrcT; tmo : 0..2; beat : boolean; gap : boolean do
  rule "cycle"
    (src = NumMembers | rev[src].count > 0) &
    (tmo = 0 | timeout_ok(tmo - 1)) &
    (!beat | (PayloadGaps & state = TX_PAYLOAD & kind != KIND_RESEND)) &
    (!gap | (RunGaps & state = TX_TRAILER)) &
    !(state = TX_TRAILER & !silent & fwd0.count >= LinkDepth)
  ==>
  var
    dep, n, n_d         : array [WinT] of CountT;
    hs, ts, rs, ys      : array [WinT] of SlotT;
    pw, fl, pend, gu    : array [WinT] of boolean;
    rdy, bar, disc      : array [WinT] of boolean;
    room, sneed         : array [WinT] of boolean;
    eligible            : array [WinT] of boolean;
    chan_kind           : array [WinT] of KindT;
    alloc, take, wr     : array [WinT] of boolean;
    mem                 : MaskT;
    pwr_fall            : boolean;
    cmd_ok, reject      : boolean;
    need                : LenT;
    select_en           : boolean;
    sel_resend          : boolean;
    sel_resend_w        : WinT;
    sel_chan            : boolean;
    sel_chan_w          : WinT;
    w                   : WinT;
    go, hdr_silent      : boolean;
    op_d                : OpT;
    next_state          : StateT;
    word                : WordT;
    alloc_op            : OpT;
    alloc_len           : LenT;
    alloc_mask          : MaskT;
    alloc_idx           : ReqIdx;
    chan_take, push     : boolean;
    rsp                 : PacketT;
    rsp_p, grp_sent     : boolean;
    group, rsp_w        : boolean;
    ack, dist           : SeqT;
    counted_rsp         : boolean;
    status, nack        : boolean;
    ack_hit             : array [SlotT] of boolean;
    done_head           : boolean;
    rewind              : boolean;
    rewind_seq          : SeqT;
    retire              : boolean;
    retire_words        : FreeT;
    alloc_words         : FreeT;
    head_d, tail_d, rsd : SeqT;
    sync_alloc          : boolean;
    disc_alloc          : boolean;
    group_error         : boolean;
    pos                 : CountT;
    owned               : array [PtrT] of boolean;
  begin
    -- ========================================================================
    -- Window state seen by the builder
    -- ========================================================================

    pwr_fall := exists d : MemberT do pwr_q[d] & !pwr[d] endexists;

    for d : MemberT do
      mem[d] := false;
      for s : SlotT do
        if win[GWin].live[s] then
          mem[d] := mem[d] | win[GWin].slot[s].mask[d];
        endif;
      endfor;
    endfor;

    for v : WinT do
      dep[v] := (v = GWin) ? GrpSlots : DstSlots;
      n[v] := (win[v].tail + SeqMod - win[v].head) % SeqMod;
      hs[v] := win[v].head % dep[v];
      ts[v] := win[v].tail % dep[v];
      rs[v] := win[v].resend % dep[v];
      ys[v] := ((win[v].tail + SeqMod - 1) % SeqMod) % dep[v];
      if v = DWin then
        pw[v] := pwr[0];
      else
        pw[v] := forall d : MemberT do pwr[d] | !mem[d] endforall;
      endif;
      fl[v] := win[v].flush_q | !pw[v];
      pend[v] := win[v].resend != win[v].tail;
      gu[v] := pend[v] & !fl[v] & win[v].slot[rs[v]].att >= AttemptLimit;
      rdy[v] := pend[v] & !fl[v] & !gu[v];
      bar[v] := n[v] > 0 & win[v].slot[ys[v]].op != OP_WRITE;
      disc[v] := fl[v] | win[v].sync_fail;
      room[v] := n[v] < dep[v];
    endfor;

    -- A READ, an empty mask or a powered-down member is failed unsent, and
    -- a mask naming a domain outside the synchronized mask needs GSYNC
    cmd_ok := chan[GWin].valid & !chan[GWin].payload;
    reject := cmd_ok &
              (chan[GWin].op != OP_WRITE |
               (forall d : MemberT do !chan[GWin].mask[d] endforall) |
               (exists d : MemberT do chan[GWin].mask[d] & !pwr[d] endexists));
    sneed[DWin] := win[DWin].sync_need;
    sneed[GWin] := win[GWin].sync_need |
                   (cmd_ok & exists d : MemberT do chan[GWin].mask[d] & !sync_mask[d] endexists);

    -- ========================================================================
    -- Channel decode and selection
    -- ========================================================================

    for v : WinT do
      chan_kind[v] := KIND_NEW;
      eligible[v] := false;
      if chan[v].valid & !chan[v].payload then
        need := (chan[v].op = OP_WRITE) ? chan[v].len : 0;
        if disc[v] then
          eligible[v] := room[v] & win[v].free >= need;
        elsif v = GWin & reject then
          eligible[v] := n[v] = 0;
        elsif sneed[v] then
          chan_kind[v] := KIND_SYNC;
          eligible[v] := n[v] = 0 & quiet_done[v];
        else
          eligible[v] := room[v] & win[v].free >= need & !bar[v] & !rdy[v];
        endif;
      endif;
    endfor;

    -- Resends first, each round-robin
    select_en := state = TX_IDLE | (state = TX_TRAILER & !gap);
    sel_resend := true;
    if rdy[dom_rr] then
      sel_resend_w := dom_rr;
    elsif rdy[1 - dom_rr] then
      sel_resend_w := 1 - dom_rr;
    else
      sel_resend := false;
    endif;
    sel_chan := true;
    if eligible[chan_rr] then
      sel_chan_w := chan_rr;
    elsif eligible[1 - chan_rr] then
      sel_chan_w := 1 - chan_rr;
    else
      sel_chan := false;
    endif;

    -- ========================================================================
    -- Builder sequence
    -- ========================================================================

    for v : WinT do
      alloc[v] := false;
      take[v] := false;
      wr[v] := false;
    endfor;
    word.idx := 0;
    word.beat := 0;
    alloc_op := OP_WRITE;
    alloc_len := 0;
    alloc_idx := 0;
    for d : MemberT do
      alloc_mask[d] := false;
    endfor;
    hdr_silent := false;
    chan_take := false;
    push := false;
    next_state := state;

    switch state
    case TX_HEADER:
      -- The selection is checked again from this cycle's window state
      w := sel;
      switch kind
      case KIND_NEW:
        hdr_silent := disc[w] | (w = GWin & reject);
        if disc[w] then
          go := true;
        elsif w = GWin & reject then
          go := n[w] = 0;
        else
          go := !sneed[w];
        endif;
      case KIND_RESEND:
        go := rdy[w];
      case KIND_SYNC:
        go := sneed[w] & n[w] = 0 & !disc[w] & !(w = GWin & reject) & quiet_done[w] &
              !(w = GWin & pwr_fall);
      endswitch;

      if !go then
        next_state := TX_IDLE;
      else
        silent := hdr_silent;
        undefine pkt;
        pkt.good := true;
        pkt.old[DWin] := false;
        pkt.old[GWin] := false;
        if kind = KIND_RESEND then
          take[w] := true;
          op_d := win[w].slot[rs[w]].op;
          pkt.seq := win[w].resend;
          left := (op_d = OP_WRITE) ? win[w].slot[rs[w]].len : 0;
          rd_ptr := win[w].slot[rs[w]].ptr;
          if op_d != OP_SYNC then
            pkt.idx := win[w].slot[rs[w]].idx;
          endif;
          if w = GWin then
            pkt.mask := win[w].slot[rs[w]].mask;
          endif;
        else
          op_d := (kind = KIND_SYNC) ? OP_SYNC : chan[w].op;
          alloc[w] := true;
          alloc_op := op_d;
          alloc_mask := chan[w].mask;
          pkt.seq := win[w].tail;
          if kind = KIND_NEW then
            alloc_len := chan[w].len;
            alloc_idx := chan[w].idx;
            pkt.idx := chan[w].idx;
            chan_take := true;
          endif;
          left := (op_d = OP_WRITE) ? chan[w].len : 0;
          if w = GWin then
            pkt.mask := chan[w].mask;
          endif;
        endif;
        if w = GWin then
          pkt.op := (op_d = OP_SYNC) ? P_GSYNC : P_GWRITE;
          mask_q := pkt.mask;
        else
          pkt.op := (op_d = OP_SYNC) ? P_SYNC : P_WRITE;
        endif;
        beats := 0;
        next_state := (left = 0) ? TX_TRAILER : TX_PAYLOAD;
      endif;

    case TX_PAYLOAD:
      -- A resend reads the replay buffer, a new request writes it
      w := sel;
      if kind = KIND_RESEND then
        if isundefined(win[w].mem[rd_ptr].idx) then
          pkt.good := false;
        elsif win[w].mem[rd_ptr].idx != pkt.idx | win[w].mem[rd_ptr].beat != beats then
          pkt.good := false;
        endif;
        rd_ptr := (rd_ptr + 1) % ReplayWords;
        left := left - 1;
        beats := beats + 1;
      elsif beat | !PayloadGaps then
        wr[w] := true;
        word.idx := chan[w].idx;
        word.beat := beats;
        left := left - 1;
        beats := beats + 1;
      endif;
      if left = 0 then
        next_state := TX_TRAILER;
      endif;

    case TX_TRAILER:
      push := !silent;
      next_state := TX_IDLE;

    else
    endswitch;

    -- ========================================================================
    -- Windows
    -- ========================================================================

    -- Response presented to the windows, if any
    rsp_p := src != NumMembers;
    if rsp_p then
      rsp := rev[src].slot[0];
      link_pop(rev[src]);
    else
      undefine rsp;
    endif;
    grp_sent := alloc[GWin] & !hdr_silent;
    group_error := false;

    for v : WinT do
      group := (v = GWin);
      rsp_w := rsp_p & (group | src = 0);

      -- response decode
      ack := 0;
      dist := 0;
      counted_rsp := true;
      if rsp_w then
        ack := group ? rsp.gack : rsp.seq;
        dist := (ack + SeqMod - win[v].head) % SeqMod;
        if group then
          counted_rsp := win[v].counted[src] | rsp.gack = (win[v].sync_seq + 1) % SeqMod;
        endif;
      endif;
      status := rsp_w & rsp.op = P_STATUS & !fl[v] & counted_rsp & dist <= n[v];
      nack := rsp_w & rsp.op = P_NACK & !fl[v] & n[v] > 0 & (!group | mem[src]);

      -- Only a STATUS acknowledges, and a group entry member by member
      for s : SlotT do
        ack_hit[s] := false;
        if status & s < dep[v] then
          pos := (s + dep[v] - hs[v]) % dep[v];
          if pos < dist & pos < n[v] then
            if win[v].slot[s].op != OP_READ then
              if group then
                ack_hit[s] := win[v].slot[s].mask[src] & !win[v].slot[s].member[src];
              else
                ack_hit[s] := !win[v].slot[s].acked;
              endif;
            endif;
          endif;
        endif;
      endfor;

      -- rewind
      rewind := tmo = v + 1 & n[v] > 0 & !fl[v];
      rewind_seq := win[v].head;
      if nack & !counted_rsp then
        rewind := true;
      elsif nack then
        if dist < n[v] then
          rewind := true;
          rewind_seq := ack;
        elsif dist > n[v] then
          rewind := true;
        endif;
      endif;

      -- retire, one entry per cycle
      done_head := false;
      if n[v] > 0 then
        if group then
          done_head := mask_within(win[v].slot[hs[v]].mask, win[v].slot[hs[v]].member);
        else
          done_head := win[v].slot[hs[v]].acked;
        endif;
      endif;
      retire := n[v] > 0 & (fl[v] | done_head);
      retire_words := 0;
      if retire then
        if win[v].slot[hs[v]].op = OP_WRITE then
          retire_words := win[v].slot[hs[v]].len;
        endif;
        complete(v, hs[v], fl[v]);
      endif;
      alloc_words := 0;
      if alloc[v] & alloc_op = OP_WRITE then
        alloc_words := alloc_len;
      endif;

      -- checks on the builder's commands
      if alloc[v] then
        assert room[v] "allocation into a full window";
        assert win[v].free >= alloc_words "allocation past the free replay words";
        if alloc_op = OP_SYNC then
          assert n[v] = 0 "SYNC allocated behind outstanding requests";
        endif;
        if !hdr_silent then
          assert !bar[v] "request sent behind an unanswered READ or SYNC";
          assert alloc_op = OP_SYNC | !sneed[v] "request sent before its SYNC";
          assert !fl[v] "request sent into a failing window";
          if group & alloc_op != OP_SYNC then
            assert mask_within(alloc_mask, sync_mask)
              "group request sent outside the synchronized mask";
          endif;
        endif;
      endif;
      if take[v] then
        assert !win[v].sync_need "resend of an entry from before a failure";
        assert (win[v].resend + SeqMod - win[v].head) % SeqMod < n[v]
          "resend of an entry outside the window";
        assert !fl[v] "resend while the window fails";
      endif;

      -- pointers
      head_d := (win[v].head + (retire ? 1 : 0)) % SeqMod;
      tail_d := (win[v].tail + (alloc[v] ? 1 : 0)) % SeqMod;
      n_d[v] := (tail_d + SeqMod - head_d) % SeqMod;
      rsd := win[v].resend;
      if take[v] then
        rsd := (rsd + 1) % SeqMod;
      endif;
      if alloc[v] & win[v].resend = win[v].tail then
        rsd := tail_d;
      endif;
      if rewind then
        rsd := rewind_seq;
      endif;
      if retire & rsd = win[v].head then
        rsd := head_d;
      endif;
      if fl[v] | gu[v] then
        rsd := tail_d;
      endif;

      -- group acknowledgement state and live flags
      sync_alloc := alloc[v] & alloc_op = OP_SYNC;
      disc_alloc := alloc[v] & hdr_silent;
      if group then
        if sync_alloc then
          win[v].sync_seq := win[v].tail;
          for d : MemberT do
            win[v].counted[d] := false;
          endfor;
        elsif rsp_w & counted_rsp then
          win[v].counted[src] := true;
        endif;
        for s : SlotT do
          if alloc[v] & s = ts[v] then
            win[v].live[s] := true;
          elsif retire & s = hs[v] then
            win[v].live[s] := false;
          endif;
        endfor;
        group_error := gu[v];
      endif;

      -- A power loss or a give-up fails everything and asks for SYNC, and
      -- so does a request failed unsent
      if gu[v] | !pw[v] | sync_alloc | disc_alloc then
        win[v].sync_need := gu[v] | !pw[v] | disc_alloc;
      endif;
      if gu[v] | !pw[v] | disc_alloc then
        win[v].sync_fail := gu[v] & pw[v] & win[v].slot[hs[v]].op = OP_SYNC;
      endif;
      win[v].flush_q := (win[v].flush_q | gu[v] | disc_alloc | !pw[v]) & n_d[v] != 0;

      -- slot table
      for s : SlotT do
        if alloc[v] & s = ts[v] then
          win[v].slot[s].op := alloc_op;
          win[v].slot[s].len := alloc_len;
          win[v].slot[s].ptr := win[v].wr_ptr;
          win[v].slot[s].att := 1;
          win[v].slot[s].silent := hdr_silent;
          if alloc_op != OP_SYNC then
            win[v].slot[s].idx := alloc_idx;
          endif;
          if group then
            win[v].slot[s].mask := alloc_mask;
            for d : MemberT do
              win[v].slot[s].member[d] := false;
            endfor;
          else
            win[v].slot[s].acked := false;
          endif;
        else
          if take[v] & s = rs[v] & win[v].slot[s].att < AttemptLimit then
            win[v].slot[s].att := win[v].slot[s].att + 1;
          endif;
          if ack_hit[s] then
            if group then
              win[v].slot[s].member[src] := true;
            else
              win[v].slot[s].acked := true;
            endif;
          endif;
        endif;
      endfor;

      -- replay buffer
      if wr[v] then
        win[v].mem[win[v].wr_ptr] := word;
        win[v].wr_ptr := (win[v].wr_ptr + 1) % ReplayWords;
      endif;
      win[v].free := win[v].free + retire_words - alloc_words;

      win[v].head := head_d;
      win[v].tail := tail_d;
      win[v].resend := rsd;
    endfor;

    -- ========================================================================
    -- Group synchronization and quiet time
    -- ========================================================================

    if group_error | !pw[GWin] then
      for d : MemberT do
        sync_mask[d] := false;
      endfor;
    elsif grp_sent then
      for d : MemberT do
        sync_mask[d] := alloc_mask[d] & pwr[d];
      endfor;
    else
      for d : MemberT do
        sync_mask[d] := sync_mask[d] & pwr[d];
      endfor;
    endif;

    -- channel beats
    if chan_take & left = 0 then
      undefine chan[sel];
      chan[sel].valid := false;
      chan[sel].payload := false;
    elsif chan_take then
      chan[sel].payload := true;
    elsif wr[DWin] | wr[GWin] then
      if left = 0 then
        undefine chan[sel];
        chan[sel].valid := false;
        chan[sel].payload := false;
      endif;
    endif;

    if push then
      link_push(fwd0, pkt);
    endif;

    -- A fall of any domain or a group failure starts the group's quiet
    -- time, and every cycle of low power restarts that of destination 0
    if pwr_fall | group_error then
      mark_old(fwd0, GWin);
      mark_old(fwd1, GWin);
      for d : MemberT do
        mark_old(rev[d], GWin);
      endfor;
      quiet_done[GWin] := false;
      drain[GWin] := 1;
    endif;
    if !pwr[0] then
      mark_old(fwd0, DWin);
      mark_old(fwd1, DWin);
      for d : MemberT do
        mark_old(rev[d], DWin);
      endfor;
      quiet_done[DWin] := false;
      drain[DWin] := 1;
    endif;
    pwr_q := pwr;

    -- ========================================================================
    -- Builder, next state
    -- ========================================================================

    if select_en & (sel_resend | sel_chan) then
      next_state := TX_HEADER;
      if sel_resend then
        kind := KIND_RESEND;
        sel := sel_resend_w;
        dom_rr := 1 - sel_resend_w;
      else
        kind := chan_kind[sel_chan_w];
        sel := sel_chan_w;
        chan_rr := 1 - sel_chan_w;
      endif;
    endif;
    state := next_state;

    -- ========================================================================
    -- Idle fields carry no meaning
    -- ========================================================================

    if state = TX_IDLE then
      undefine kind;
      undefine sel;
    endif;
    if state != TX_PAYLOAD then
      undefine left;
      undefine beats;
    endif;
    if state != TX_PAYLOAD | kind != KIND_RESEND then
      undefine rd_ptr;
    endif;
    if state = TX_IDLE | state = TX_HEADER then
      undefine silent;
      undefine pkt;
    endif;
    if state = TX_IDLE | state = TX_HEADER | sel != GWin then
      for d : MemberT do
        mask_q[d] := false;
      endfor;
    endif;

    -- A round-robin pointer over one active side carries no meaning
    if (offered[DWin] = NumDst & !chan[DWin].valid) |
       (offered[GWin] = NumGrp & !chan[GWin].valid) then
      chan_rr := 0;
    endif;
    if (offered[DWin] = NumDst & !chan[DWin].valid & n_d[DWin] = 0) |
       (offered[GWin] = NumGrp & !chan[GWin].valid & n_d[GWin] = 0) then
      dom_rr := 0;
    endif;

    for v : WinT do
      for p : PtrT do
        owned[p] := state = TX_PAYLOAD & kind = KIND_RESEND & sel = v &
                    (p + ReplayWords - rd_ptr) % ReplayWords < left;
      endfor;
      for s : SlotT do
        if s < dep[v] & (s + dep[v] - win[v].head % dep[v]) % dep[v] < n_d[v] then
          if win[v].slot[s].op = OP_WRITE then
            for p : PtrT do
              if (p + ReplayWords - win[v].slot[s].ptr) % ReplayWords < win[v].slot[s].len then
                owned[p] := true;
              endif;
            endfor;
          endif;
        else
          undefine win[v].slot[s];
        endif;
      endfor;
      for p : PtrT do
        if !owned[p] then
          undefine win[v].mem[p];
        endif;
      endfor;
    endfor;
  endrule;
endruleset;

-- Request channels
-- ============================================================================

-- A group command of one or two members, or a READ that is failed unsent
ruleset m0 : boolean; m1 : boolean; rd : boolean; len : 1..MaxLen do
  rule "group channel offers a request"
    !chan[GWin].valid & offered[GWin] < NumGrp &
    (m0 | m1) & (!GrpBoth | (m0 & m1)) & (!rd | (GrpReads & len = 1))
  ==>
  var i : ReqIdx;
  begin
    i := offered[GWin];
    chan[GWin].valid := true;
    chan[GWin].payload := false;
    chan[GWin].op := rd ? OP_READ : OP_WRITE;
    chan[GWin].len := len;
    chan[GWin].mask[0] := m0;
    chan[GWin].mask[1] := m1;
    chan[GWin].idx := i;
    gmask[i] := chan[GWin].mask;
    offered[GWin] := i + 1;
  endrule;
endruleset;

rule "member 0's channel offers a WRITE"
  !chan[DWin].valid & offered[DWin] < NumDst
==>
begin
  chan[DWin].valid := true;
  chan[DWin].payload := false;
  chan[DWin].op := OP_WRITE;
  chan[DWin].len := 1;
  chan[DWin].mask[0] := true;
  chan[DWin].mask[1] := false;
  chan[DWin].idx := offered[DWin];
  offered[DWin] := offered[DWin] + 1;
endrule;

-- ============================================================================
-- Power
-- ============================================================================

-- The host sees each level for a cycle at least. A falling domain's
-- endpoint is reset at once, and its node delivers nothing while low.
ruleset d : MemberT do
  rule "member loses power"
    power_lost < PowerLosses & pwr[d] & pwr_q[d]
  ==>
  begin
    pwr[d] := false;
    power_lost := power_lost + 1;
    ep[d].expected := 0;
    ep[d].gexpected := 0;
    ep[d].dst_synced := false;
    ep[d].grp_synced := false;
    ep[d].nack_count := 0;
    ep[d].status_wait := false;
  endrule;

  rule "member power returns"
    !pwr[d] & !pwr_q[d]
  ==>
  begin
    pwr[d] := true;
  endrule;
endruleset;

-- The quiet timer runs response_timeout cycles, longer than a round trip,
-- so every request sent before the event has arrived and every response
-- sent before that has returned. The destination timer runs from the
-- last cycle of low power.
ruleset w : WinT do
  rule "old requests have arrived"
    drain[w] = 1 & !has_old(fwd0, w) & !has_old(fwd1, w) & (w = GWin | pwr[0])
  ==>
  begin
    for d : MemberT do
      mark_old(rev[d], w);
    endfor;
    drain[w] := 2;
  endrule;

  rule "old responses have returned"
    drain[w] = 2 & (forall d : MemberT do !has_old(rev[d], w) endforall) &
    (w = GWin | pwr[0])
  ==>
  begin
    drain[w] := 0;
    quiet_done[w] := true;
  endrule;
endruleset;

-- ============================================================================
-- Endpoints
-- ============================================================================

procedure apply_group(d : MemberT; p : PacketT);
var i : ReqIdx;
begin
  i := p.idx;
  assert p.good "group write applied with another request's payload";
  assert gmask[i][d] "group write applied by a member outside its mask";
  assert !gapplied[d][i] "group write applied twice";
  for j : ReqIdx do
    if j < i & gmask[j][d] then
      assert gapplied[d][j] | result[GWin][j] = CPL_LINK_ERROR "group write applied past a lost one";
    endif;
    if j > i then
      assert !gapplied[d][j] "group write applied out of order";
    endif;
  endfor;
  gapplied[d][i] := true;
end;

procedure apply_dest(p : PacketT);
var i : ReqIdx;
begin
  i := p.idx;
  assert p.good "write applied with another request's payload";
  assert !dapplied[i] "request applied twice";
  for j : ReqIdx do
    if j < i then
      assert dapplied[j] | result[DWin][j] = CPL_LINK_ERROR "request applied past a lost one";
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
    if ep[d].nack_count < QueueDepth then
      ep[d].nack_count := ep[d].nack_count + 1;
    endif;
  else
    switch p.op
    case P_SYNC:
      ep[d].expected := (p.seq + 1) % SeqMod;
      ep[d].dst_synced := true;
      ep[d].status_wait := true;
    case P_GSYNC:
      ep[d].gexpected := (p.seq + 1) % SeqMod;
      ep[d].grp_synced := true;
      ep[d].status_wait := true;
    case P_WRITE:
      dist := seq_dist(p.seq, ep[d].expected);
      if !ep[d].dst_synced then
      elsif dist = 0 then
        apply_dest(p);
        ep[d].expected := (ep[d].expected + 1) % SeqMod;
        ep[d].status_wait := true;
      elsif dist >= DupLow then
        ep[d].status_wait := true;
      endif;
    case P_GWRITE:
      dist := seq_dist(p.seq, ep[d].gexpected);
      if !ep[d].grp_synced then
      elsif dist = 0 then
        apply_group(d, p);
        ep[d].gexpected := (ep[d].gexpected + 1) % SeqMod;
        ep[d].status_wait := true;
      elsif dist >= DupLow then
        ep[d].status_wait := true;
      endif;
    else
      error "endpoint got a response";
    endswitch;
  endif;
end;

-- Node 0 delivers its own packets and passes group packets for node 1.
-- A powered-down node delivers nothing, and a packet that passes its
-- last member returns to the host, which drops it.
ruleset corrupt : boolean do
  rule "node 0 takes a packet"
    fwd0.count > 0 & (!corrupt | faults < Faults) &
    !((fwd0.slot[0].op = P_GWRITE | fwd0.slot[0].op = P_GSYNC) &
      fwd0.slot[0].mask[1] & fwd1.count >= LinkDepth)
  ==>
  var p : PacketT;
  begin
    p := fwd0.slot[0];
    link_pop(fwd0);
    if corrupt then
      faults := faults + 1;
    endif;
    if p.op = P_GWRITE | p.op = P_GSYNC then
      if p.mask[0] & pwr[0] then
        receive(0, p, corrupt);
      endif;
      if p.mask[1] then
        link_push(fwd1, p);
      endif;
    elsif pwr[0] then
      receive(0, p, corrupt);
    endif;
  endrule;

  rule "node 1 takes a packet"
    fwd1.count > 0 & (!corrupt | faults < Faults)
  ==>
  var p : PacketT;
  begin
    p := fwd1.slot[0];
    link_pop(fwd1);
    if corrupt then
      faults := faults + 1;
    endif;
    if pwr[1] then
      receive(1, p, corrupt);
    endif;
  endrule;
endruleset;

rule "link into node 0 loses a packet"
  fwd0.count > 0 & faults < Faults
==>
begin
  link_pop(fwd0);
  faults := faults + 1;
endrule;

rule "link into node 1 loses a packet"
  fwd1.count > 0 & faults < Faults
==>
begin
  link_pop(fwd1);
  faults := faults + 1;
endrule;

-- A response with a bad CRC is dropped by the host, so corruption and
-- loss are one rule. Both acknowledgements are taken as the header leaves.
ruleset d : MemberT do
  rule "return link loses a response"
    rev[d].count > 0 & faults < Faults
  ==>
  begin
    link_pop(rev[d]);
    faults := faults + 1;
  endrule;

  rule "endpoint sends"
    pwr[d] & (ep[d].nack_count > 0 | ep[d].status_wait) & rev[d].count < LinkDepth
  ==>
  var r : PacketT;
  begin
    undefine r;
    r.seq := ep[d].expected;
    r.gack := ep[d].gexpected;
    for v : WinT do
      r.old[v] := false;
    endfor;
    if ep[d].nack_count > 0 then
      r.op := P_NACK;
      ep[d].nack_count := ep[d].nack_count - 1;
    else
      r.op := P_STATUS;
      ep[d].status_wait := false;
    endif;
    link_push(rev[d], r);
  endrule;
endruleset;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
begin
  undefine win;
  for v : WinT do
    win[v].head := (v = GWin) ? GrpFirst : DstFirst;
    win[v].tail := win[v].head;
    win[v].resend := win[v].head;
    win[v].wr_ptr := (v = GWin) ? ReplayFirst : 0;
    win[v].free := ReplayWords;
    win[v].sync_need := true;
    win[v].sync_fail := false;
    win[v].flush_q := false;
    quiet_done[v] := true;
    drain[v] := 0;
    undefine chan[v];
    chan[v].valid := false;
    chan[v].payload := false;
    offered[v] := 0;
    completed[v] := 0;
    for i : ReqIdx do
      result[v][i] := CPL_NONE;
    endfor;
  endfor;
  for s : SlotT do
    win[GWin].live[s] := false;
  endfor;
  win[GWin].sync_seq := GrpFirst;
  for d : MemberT do
    win[GWin].counted[d] := false;
    sync_mask[d] := false;
    pwr[d] := true;
    pwr_q[d] := true;
    mask_q[d] := false;
    ep[d].expected := 0;
    ep[d].gexpected := 0;
    ep[d].dst_synced := false;
    ep[d].grp_synced := false;
    ep[d].nack_count := 0;
    ep[d].status_wait := false;
    undefine rev[d];
    rev[d].count := 0;
    for i : ReqIdx do
      gapplied[d][i] := false;
    endfor;
  endfor;
  for i : ReqIdx do
    dapplied[i] := false;
  endfor;
  undefine gmask;
  state := TX_IDLE;
  undefine kind;
  undefine sel;
  undefine left;
  undefine beats;
  undefine rd_ptr;
  undefine silent;
  undefine pkt;
  chan_rr := 0;
  dom_rr := 0;
  undefine fwd0;
  undefine fwd1;
  fwd0.count := 0;
  fwd1.count := 0;
  power_lost := 0;
  faults := 0;
endstartstate;

-- ============================================================================
-- Properties
-- ============================================================================

-- Words held by the outstanding WRITEs, and no word held twice
function replay_ok(v : WinT) : boolean;
var words : 0..GrpSlots*MaxLen;
    held  : array [PtrT] of boolean;
begin
  words := 0;
  for p : PtrT do
    held[p] := false;
  endfor;
  for s : SlotT do
    if slot_in_use(v, s) then
      if win[v].slot[s].op = OP_WRITE then
        words := words + win[v].slot[s].len;
        for p : PtrT do
          if (p + ReplayWords - win[v].slot[s].ptr) % ReplayWords < win[v].slot[s].len then
            if held[p] then
              return false;
            endif;
            held[p] := true;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  return win[v].free + words = ReplayWords;
end;

-- Idle flags before their register, as the host forms them
function dom_quiet(d : MemberT) : boolean;
var m : MaskT;
begin
  if d = 0 then
    if win_count(DWin) > 0 | chan_offer(DWin) | (state != TX_IDLE & sel = DWin) then
      return false;
    endif;
  endif;
  m := members();
  if m[d] then
    return false;
  endif;
  if chan_offer(GWin) & chan[GWin].mask[d] then
    return false;
  endif;
  return !((state = TX_PAYLOAD | state = TX_TRAILER) & sel = GWin & mask_q[d]);
end;

function group_quiet() : boolean;
begin
  return win_count(GWin) = 0 & !chan_offer(GWin) & !(state != TX_IDLE & sel = GWin);
end;

invariant "windows within their depth and resend pointers inside"
  forall v : WinT do
    win_count(v) <= depth(v) & seq_dist(win[v].resend, win[v].head) <= win_count(v)
  endforall;

invariant "live flags follow the pointers"
  forall s : SlotT do
    win[GWin].live[s] = slot_in_use(GWin, s)
  endforall;

invariant "free replay words match the outstanding WRITEs, each held once"
  forall v : WinT do
    replay_ok(v)
  endforall;

invariant "a window that needs SYNC is failing its entries"
  forall v : WinT do
    (win[v].sync_need & win_count(v) > 0) -> flushing(v)
  endforall;

invariant "SYNC is alone in its window"
  forall v : WinT do
    forall s : SlotT do
      (slot_in_use(v, s) & win[v].slot[s].op = OP_SYNC) -> win_count(v) = 1
    endforall
  endforall;

invariant "an idle domain has no request outstanding"
  forall d : MemberT do
    dom_quiet(d) ->
      (forall i : ReqIdx do
         (i < offered[GWin] & gmask[i][d] -> result[GWin][i] != CPL_NONE) &
         (d = 0 & i < offered[DWin] -> result[DWin][i] != CPL_NONE)
       endforall)
  endforall;

invariant "an idle group has no request outstanding"
  group_quiet() ->
    (forall i : ReqIdx do
       i < offered[GWin] -> result[GWin][i] != CPL_NONE
     endforall);

liveness "every request can complete"
  !CheckProgress | (completed[GWin] = NumGrp & completed[DWin] = NumDst);
