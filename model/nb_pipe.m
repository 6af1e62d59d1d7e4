-- Tag pipeline of one bank, cycle by cycle, with two lines in one set of one LLC way and one SF way

const
  CORE_COUNT: 2;
  LINE_COUNT: 2;
  MSHR_COUNT: 2;
  WBB_COUNT: 3;
  WBB_RESERVE: 1;
  TRK_COUNT: 5;
  WPT_COUNT: 2;
  BUSY_OPS: 4;

  -- A data beat is STALE or holds the latest write of line l, encoded l + 1.
  -- Beats are kept apart so that a buffer reused in mid-copy shows up.
  STALE: 0;

type
  Core: 0..CORE_COUNT-1;
  Line: 0..LINE_COUNT-1;
  Value: 0..LINE_COUNT;
  TrkId: 0..TRK_COUNT-1;
  ChainCount: 0..TRK_COUNT;
  ChainIndex: 0..TRK_COUNT-1;
  Beat: 0..1;
  BeatCount: 0..2;
  WptId: 0..WPT_COUNT-1;
  SnoopCount: 0..CORE_COUNT;

  Mesi: enum { MESI_I, MESI_S, MESI_E, MESI_M };
  OpKind: enum { OP_RS, OP_WB, OP_EN, OP_BI, OP_VIC, OP_CLEANUP, OP_DATA };
  Phase: enum { PH_ISSUE, PH_WAIT, PH_PASS, PH_LIVE, PH_DRAIN };

  LineData: array [Beat] of Value;

  SfRow: record
    valid: boolean;
    line: Line;
    pres: array [Core] of boolean;
    excl: boolean;
  end;

  LlcRow: record
    valid: boolean;
    line: Line;
    dirty: boolean;
  end;

  Stage: record
    valid: boolean;
    trk: TrkId;
    kind: OpKind;
    line: Line;
    fresh: boolean;
    fwd: boolean;
    fwd_src: TrkId;
    spare_valid: boolean;
    spare: TrkId;
    sf: SfRow;
    llc: LlcRow;
    take_sf: boolean;
    take_llc: boolean;
  end;

  Tracker: record
    valid: boolean;
    kind: OpKind;
    phase: Phase;
    line: Line;
    core: Core;
    retry: boolean;
    in_pipe: boolean;
    sf_own: boolean;
    llc_own: boolean;
    snoops: SnoopCount;
    from_owner: boolean;
    need_mem: boolean;
    ar_out: boolean;
    has_data: boolean;
    data: LineData;
    dirty: boolean;
    dead: boolean;
    grant: Mesi;
    responded: boolean;
    ack_wait: boolean;
    mem_write: boolean;
    aw_sent: boolean;
    w_beat: BeatCount;
    wpt: WptId;
    cleanup: boolean;
    cleanup_core: Core;
    fwd: boolean;
    fwd_src: TrkId;
    copy_beat: BeatCount;
  end;

  L2Line: record
    st: Mesi;
    data: Value;
    eb: boolean;
    eb_excl: boolean;
    eb_dirty: boolean;
    eb_data: Value;
    eb_live: boolean;
  end;

  L2Req: record
    valid: boolean;
    line: Line;
  end;

  ReqQueue: record
    valid: boolean;
    line: Line;
    issued: boolean;
  end;

  WbQueue: record
    valid: boolean;
    notice: boolean;
    dead: boolean;
    data: Value;
    issued: boolean;
  end;

  SnpSlot: record
    valid: boolean;
    inv: boolean;
    trk: TrkId;
  end;

  SnpRspSlot: record
    valid: boolean;
    trk: TrkId;
    has_data: boolean;
    dirty: boolean;
    final_shared: boolean;
    data: Value;
  end;

  AckSlot: record
    valid: boolean;
    trk: TrkId;
  end;

  WptEntry: record
    valid: boolean;
    line: Line;
    data: LineData;
    beats: BeatCount;
  end;

  Chain: record
    count: ChainCount;
    entry: array [ChainIndex] of TrkId;
  end;

var
  -- L2 side
  l2: array [Core] of array [Line] of L2Line;
  l2_req: array [Core] of L2Req;

  -- channels
  req_q: array [Core] of ReqQueue;
  wb_q: array [Core] of array [Line] of WbQueue;
  snp_ch: array [Core] of array [Line] of SnpSlot;
  snprsp_ch: array [Core] of array [Line] of SnpRspSlot;
  wback_ch: array [Core] of array [Line] of boolean;
  ack_ch: array [Core] of AckSlot;

  -- bank with one set, rows read in P1 and written in P5
  sf: SfRow;
  llc: LlcRow;
  llc_data: LineData;
  p1: Stage;
  p2: Stage;
  p3: Stage;
  p4: Stage;
  p5: Stage;
  rr_core: Core;

  -- trackers 0..1 are MSHRs (one per core), 2..4 WBBs
  trk: array [TrkId] of Tracker;
  chain: array [Line] of Chain;

  -- memory port and memory
  wpt: array [WptId] of WptEntry;
  mem: array [Line] of LineData;

  -- operations the L2s may still start before the slice is next idle
  ops_left: 0..BUSY_OPS;


-- Helpers

function Current(l: Line): Value;
begin
  return l + 1;
end;

function IsMshr(t: TrkId): boolean;
begin
  return t < MSHR_COUNT;
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure FreeTrk(t: TrkId);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

function NewTrk(kind: OpKind; l: Line; ph: Phase): Tracker;
var r: Tracker;
begin
  clear r;
  undefine r.core;
  undefine r.data;
  undefine r.grant;
  undefine r.wpt;
  undefine r.cleanup_core;
  undefine r.fwd_src;
  r.valid := true;
  r.kind := kind;
  r.line := l;
  r.phase := ph;
  return r;
end;

procedure AgeValue(var v: Value);
begin
  if !isundefined(v) then
    v := STALE;
  end;
end;

procedure AgeData(var d: LineData);
begin
  for b: Beat do
    AgeValue(d[b]);
  end;
end;

-- A new write of l ages every other copy of l
procedure NewWrite(l: Line);
begin
  for c: Core do
    AgeValue(l2[c][l].data);
    AgeValue(l2[c][l].eb_data);
    if wb_q[c][l].valid & !wb_q[c][l].notice then
      AgeValue(wb_q[c][l].data);
    end;
    AgeValue(snprsp_ch[c][l].data);
  end;
  for t: TrkId do
    if trk[t].valid & trk[t].line = l then
      AgeData(trk[t].data);
    end;
  end;
  if llc.valid & llc.line = l then
    AgeData(llc_data);
  end;
  AgeData(mem[l]);
  for w: WptId do
    if wpt[w].valid & wpt[w].line = l then
      AgeData(wpt[w].data);
    end;
  end;
end;

-- A WBB is reserved while a pass in the pipeline holds it as its spare
function Reserved(t: TrkId): boolean;
begin
  return (p1.valid & p1.spare_valid & p1.spare = t) |
         (p2.valid & p2.spare_valid & p2.spare = t) |
         (p3.valid & p3.spare_valid & p3.spare = t) |
         (p4.valid & p4.spare_valid & p4.spare = t) |
         (p5.valid & p5.spare_valid & p5.spare = t);
end;

function FirstFreeWbb(skip_valid: boolean; skip: TrkId): TrkId;
begin
  for t: TrkId do
    if !IsMshr(t) & !trk[t].valid & !Reserved(t) &
       !(skip_valid & t = skip) then
      return t;
    end;
  end;
  return 0;
end;

function FreeUnreserved(): 0..WBB_COUNT;
var n: 0..WBB_COUNT;
begin
  n := 0;
  for t: TrkId do
    if !IsMshr(t) & !trk[t].valid & !Reserved(t) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Forwarding source stays pinned while any copy from it is pending
function Pinned(w: TrkId): boolean;
begin
  return (exists t: TrkId do
            trk[t].valid & trk[t].fwd & trk[t].fwd_src = w
          end) |
         (p1.valid & p1.fwd & p1.fwd_src = w) |
         (p2.valid & p2.fwd & p2.fwd_src = w) |
         (p3.valid & p3.fwd & p3.fwd_src = w) |
         (p4.valid & p4.fwd & p4.fwd_src = w) |
         (p5.valid & p5.fwd & p5.fwd_src = w);
end;

-- Writes of one line leave for memory in chain order
function EarlierWriter(t: TrkId): boolean;
var l: Line;
begin
  l := trk[t].line;
  for i: ChainIndex do
    if i < chain[l].count then
      if chain[l].entry[i] = t then
        return false;
      end;
      if trk[chain[l].entry[i]].mem_write & !trk[chain[l].entry[i]].aw_sent then
        return true;
      end;
    end;
  end;
  return false;
end;

function WptHit(l: Line): boolean;
begin
  return exists w: WptId do wpt[w].valid & wpt[w].line = l end;
end;

function PresCount(s: SfRow): SnoopCount;
var n: SnoopCount;
begin
  n := 0;
  for c: Core do
    if s.pres[c] then
      n := n + 1;
    end;
  end;
  return n;
end;


-- Chains

procedure ChainAppend(l: Line; t: TrkId);
begin
  assert chain[l].count < TRK_COUNT "chain overflow";
  chain[l].entry[chain[l].count] := t;
  chain[l].count := chain[l].count + 1;
end;

procedure ChainRemove(l: Line; t: TrkId);
var found: boolean;
begin
  found := false;
  for i: ChainIndex do
    if i < chain[l].count then
      if !found & chain[l].entry[i] = t then
        found := true;
      end;
      if found then
        if i + 1 < chain[l].count then
          chain[l].entry[i] := chain[l].entry[i + 1];
        else
          undefine chain[l].entry[i];
        end;
      end;
    end;
  end;
  assert found "retired tracker not in its chain";
  chain[l].count := chain[l].count - 1;
end;

-- A back-invalidation or dirty-victim WBB joins its line's chain ahead of
-- every tracker that has not made its pass yet.
procedure ChainInsert(l: Line; t: TrkId);
var pos: ChainCount;
    found: boolean;
begin
  assert chain[l].count < TRK_COUNT "chain overflow";
  pos := chain[l].count;
  found := false;
  for i: ChainIndex do
    if !found & i < chain[l].count then
      if trk[chain[l].entry[i]].phase = PH_WAIT |
         trk[chain[l].entry[i]].phase = PH_PASS then
        found := true;
        pos := i;
      end;
    end;
  end;
  for i: ChainIndex do
    if TRK_COUNT - 1 - i > pos & TRK_COUNT - 1 - i <= chain[l].count then
      chain[l].entry[TRK_COUNT - 1 - i] := chain[l].entry[TRK_COUNT - 2 - i];
    end;
  end;
  chain[l].entry[pos] := t;
  chain[l].count := chain[l].count + 1;
end;

function ChainTail(l: Line): TrkId;
begin
  return chain[l].entry[chain[l].count - 1];
end;

procedure Retire(t: TrkId);
begin
  ChainRemove(trk[t].line, t);
  FreeTrk(t);
  -- a pass squashed for busy ways retries after any retirement
  for u: TrkId do
    if trk[u].valid then
      trk[u].retry := false;
    end;
  end;
end;


-- Snoops and responses

procedure SendSnoop(c: Core; l: Line; inv: boolean; t: TrkId);
begin
  if snp_ch[c][l].valid | snprsp_ch[c][l].valid then
    error "second snoop to one core and line";
  end;
  snp_ch[c][l].valid := true;
  snp_ch[c][l].inv := inv;
  snp_ch[c][l].trk := t;
end;


-- P1 hazard CAM, set conflict and row read

function SetConflict(): boolean;
begin
  return p2.valid | p3.valid | p4.valid | p5.valid;
end;

-- Returns true when the op goes on to P2
function DoP1(var s: Stage; conflict: boolean): boolean;
var l: Line;
    tail: TrkId;
begin
  l := s.line;
  if conflict then
    if s.fresh then
      -- back to its queue, tracker given up
      if IsMshr(s.trk) then
        req_q[s.trk].issued := false;
      else
        wb_q[trk[s.trk].core][l].issued := false;
      end;
      FreeTrk(s.trk);
    else
      trk[s.trk].in_pipe := false;
    end;
    return false;
  end;

  if s.fresh then
    if IsMshr(s.trk) then
      undefine req_q[s.trk];
      req_q[s.trk].valid := false;
    else
      undefine wb_q[trk[s.trk].core][l];
      wb_q[trk[s.trk].core][l].valid := false;
    end;
    if chain[l].count > 0 then
      tail := ChainTail(l);
      ChainAppend(l, s.trk);
      if s.kind = OP_RS & !IsMshr(tail) & trk[tail].phase = PH_DRAIN &
         trk[tail].has_data then
        s.fwd := true;
        s.fwd_src := tail;
      else
        trk[s.trk].phase := PH_WAIT;
        trk[s.trk].in_pipe := false;
        return false;
      end;
    else
      ChainAppend(l, s.trk);
    end;
    trk[s.trk].phase := PH_PASS;
  elsif trk[s.trk].phase = PH_WAIT then
    -- a woken tracker re-checks that nothing was inserted ahead of it
    if chain[l].entry[0] != s.trk then
      trk[s.trk].in_pipe := false;
      return false;
    end;
    trk[s.trk].phase := PH_PASS;
  end;

  s.sf := sf;
  s.llc := llc;
  return true;
end;


-- P3 victims under busy-way masks

function SfWayBusy(): boolean;
begin
  return exists t: TrkId do trk[t].valid & trk[t].sf_own end;
end;

function LlcWayBusy(): boolean;
begin
  return exists t: TrkId do trk[t].valid & trk[t].llc_own end;
end;

-- Returns true when the op goes on to P4
function DoP3(var s: Stage): boolean;
var l: Line;
    needs_sf: boolean;
    needs_llc: boolean;
begin
  l := s.line;
  s.take_sf := false;
  s.take_llc := false;
  needs_sf := s.kind = OP_RS & s.sf.valid & s.sf.line != l;
  needs_llc := s.kind = OP_WB & !trk[s.trk].dead &
               s.sf.valid & s.sf.line = l & s.sf.pres[trk[s.trk].core] &
               s.llc.valid & s.llc.line != l;
  if needs_sf then
    if SfWayBusy() then
      return false;
    end;
    s.take_sf := true;
  end;
  if needs_llc then
    if LlcWayBusy() then
      return false;
    end;
    s.take_llc := true;
  end;
  return true;
end;

procedure SquashP3(var s: Stage);
begin
  trk[s.trk].in_pipe := false;
  if s.fwd then
    -- a forwarded read that cannot pass waits behind its source
    trk[s.trk].phase := PH_WAIT;
  elsif s.kind = OP_RS | s.kind = OP_WB then
    trk[s.trk].phase := PH_WAIT;
    trk[s.trk].retry := true;
  end;
end;


-- P5 decision and row write

procedure NewDrainWbb(t: TrkId; kind: OpKind; l: Line; d: LineData);
begin
  trk[t] := NewTrk(kind, l, PH_DRAIN);
  trk[t].has_data := true;
  trk[t].data := d;
  trk[t].dirty := true;
  trk[t].mem_write := true;
end;

procedure DoP5(var s: Stage);
var l: Line;
    t: TrkId;
    c: Core;
    victim: Line;
    bt: TrkId;
begin
  l := s.line;
  t := s.trk;
  trk[t].in_pipe := false;

  -- both rows are written back whole from what P1 read
  sf := s.sf;
  llc := s.llc;

  switch s.kind
  case OP_RS:
    c := trk[t].core;
    trk[t].phase := PH_LIVE;

    -- SF entry, taking the victim way if needed
    if !(sf.valid & sf.line = l) then
      if sf.valid then
        assert s.take_sf "SF way replaced without a victim decision";
        victim := sf.line;
        assert s.spare_valid "back-invalidation without a spare WBB";
        bt := s.spare;
        trk[bt] := NewTrk(OP_BI, victim, PH_LIVE);
        for o: Core do
          if sf.pres[o] then
            SendSnoop(o, victim, true, bt);
            trk[bt].snoops := trk[bt].snoops + 1;
          end;
        end;
        ChainInsert(victim, bt);
        if trk[bt].snoops = 0 then
          Retire(bt);
        end;
      end;
      sf.valid := true;
      sf.line := l;
      for o: Core do
        sf.pres[o] := false;
      end;
      sf.excl := false;
    end;
    trk[t].sf_own := true;

    if sf.pres[c] then
      error "read from a core already in presence";
    end;
    if sf.excl then
      for o: Core do
        if sf.pres[o] then
          SendSnoop(o, l, false, t);
          trk[t].snoops := trk[t].snoops + 1;
        end;
      end;
      trk[t].from_owner := true;
      trk[t].grant := MESI_S;
      sf.excl := false;
      if llc.valid & llc.line = l then
        undefine llc;
        llc.valid := false;
        undefine llc_data;
      end;
    else
      if PresCount(sf) = 0 then
        sf.excl := true;
        trk[t].grant := MESI_E;
      else
        trk[t].grant := MESI_S;
      end;
      -- an LLC copy is newer than a draining WBB, so it wins over forwarding
      if llc.valid & llc.line = l then
        trk[t].llc_own := true;
        trk[t].has_data := true;
        trk[t].data := llc_data;
        if llc.dirty & sf.excl then
          trk[t].grant := MESI_M;
          trk[t].dirty := true;
          llc.dirty := false;
        end;
      elsif s.fwd then
        trk[t].fwd := true;
        trk[t].fwd_src := s.fwd_src;
        trk[t].copy_beat := 0;
      else
        trk[t].need_mem := true;
      end;
    end;
    sf.pres[c] := true;

  case OP_WB, OP_EN:
    c := trk[t].core;
    wback_ch[c][l] := true;
    if !(sf.valid & sf.line = l & sf.pres[c]) then
      assert !(s.kind = OP_WB & l2[c][l].eb_dirty) "stale write-back dropped owed dirty data";
      Retire(t);
      return;
    end;
    sf.pres[c] := false;
    if PresCount(sf) = 0 then
      undefine sf;
      sf.valid := false;
    end;
    if s.kind = OP_WB then
      if llc.valid & llc.line = l then
        llc_data := trk[t].data;
        llc.dirty := true;
      elsif !trk[t].dead | !llc.valid then
        if llc.valid then
          assert s.take_llc "LLC way replaced without a victim decision";
          if llc.dirty then
            assert s.spare_valid "dirty victim without a spare WBB";
            NewDrainWbb(s.spare, OP_VIC, llc.line, llc_data);
            ChainInsert(llc.line, s.spare);
          end;
        end;
        llc.valid := true;
        llc.line := l;
        llc.dirty := true;
        llc_data := trk[t].data;
      else
        trk[t].phase := PH_DRAIN;
        trk[t].mem_write := true;
        return;
      end;
    end;
    Retire(t);

  case OP_CLEANUP:
    if !(sf.valid & sf.line = l) then
      error "cleanup pass without the SF entry";
    end;
    sf.pres[trk[t].cleanup_core] := false;
    trk[t].cleanup := false;
    undefine trk[t].cleanup_core;

  case OP_DATA:
    if llc.valid & llc.line = l then
      llc_data := trk[t].data;
      llc.dirty := true;
      Retire(t);
    elsif !llc.valid then
      llc.valid := true;
      llc.line := l;
      llc.dirty := true;
      llc_data := trk[t].data;
      Retire(t);
    else
      trk[t].phase := PH_DRAIN;
      trk[t].mem_write := true;
    end;
  end;
end;


-- Tracker work in one cycle

procedure TrackerCycle();
var l: Line;
    w: WptId;
    found: boolean;
    done: boolean;
    src: TrkId;
begin
  for t: TrkId do
    if trk[t].valid then
      l := trk[t].line;
      done := false;

      -- forwarding copy, one beat a cycle
      if trk[t].fwd & trk[t].phase = PH_LIVE then
        src := trk[t].fwd_src;
        assert trk[src].valid & trk[src].line = l "forwarding source gone";
        trk[t].data[trk[t].copy_beat] := trk[src].data[trk[t].copy_beat];
        trk[t].copy_beat := trk[t].copy_beat + 1;
        if trk[t].copy_beat = 2 then
          trk[t].fwd := false;
          undefine trk[t].fwd_src;
          trk[t].has_data := true;
        end;

      -- DAT
      elsif trk[t].kind = OP_RS & trk[t].phase = PH_LIVE & trk[t].has_data &
            trk[t].snoops = 0 & !trk[t].responded then
        -- both beats in one step, then the L2 takes the line and queues CompAck
        assert l2_req[trk[t].core].valid & l2_req[trk[t].core].line = l
               "DAT without a request";
        assert trk[t].data[0] = Current(l) & trk[t].data[1] = Current(l)
               "read returned a stale value";
        l2[trk[t].core][l].st := trk[t].grant;
        l2[trk[t].core][l].data := Current(l);
        undefine l2_req[trk[t].core];
        l2_req[trk[t].core].valid := false;
        ack_ch[trk[t].core].valid := true;
        ack_ch[trk[t].core].trk := t;
        if trk[t].grant = MESI_M then
          trk[t].dirty := false;
        end;
        trk[t].responded := true;
        trk[t].ack_wait := true;
        undefine trk[t].grant;
        if !trk[t].mem_write then
          undefine trk[t].data;
        end;
      end;

      -- AXI write, AW then two W beats
      if trk[t].mem_write & trk[t].has_data & trk[t].snoops = 0 then
        if !trk[t].aw_sent then
          if !WptHit(l) & !EarlierWriter(t) then
            found := false;
            for v: WptId do
              if !found & !wpt[v].valid then
                found := true;
                w := v;
              end;
            end;
            if found then
              wpt[w].valid := true;
              wpt[w].line := l;
              wpt[w].beats := 0;
              trk[t].wpt := w;
              trk[t].aw_sent := true;
              trk[t].w_beat := 0;
            end;
          end;
        else
          w := trk[t].wpt;
          wpt[w].data[trk[t].w_beat] := trk[t].data[trk[t].w_beat];
          wpt[w].beats := wpt[w].beats + 1;
          trk[t].w_beat := trk[t].w_beat + 1;
          if trk[t].w_beat = 2 then
            trk[t].mem_write := false;
            trk[t].aw_sent := false;
            trk[t].dirty := false;
            undefine trk[t].wpt;
          end;
        end;
      end;

      -- AXI read request
      if trk[t].need_mem & !trk[t].ar_out & !WptHit(l) then
        trk[t].ar_out := true;
      end;

      -- retirement
      switch trk[t].kind
      case OP_RS:
        done := trk[t].phase = PH_LIVE & trk[t].responded & !trk[t].ack_wait &
                !trk[t].mem_write & !trk[t].cleanup;
      case OP_WB, OP_VIC, OP_BI:
        done := trk[t].phase = PH_DRAIN & !trk[t].mem_write & !Pinned(t);
      else
        done := false;
      end;
      if done then
        Retire(t);
      end;
    end;
  end;
end;


-- P0 arbitration from the state at the start of the cycle

function Repass(t: TrkId): boolean;
begin
  if !trk[t].valid | trk[t].in_pipe then
    return false;
  end;
  if trk[t].phase = PH_WAIT & !trk[t].retry & chain[trk[t].line].count > 0 &
     chain[trk[t].line].entry[0] = t then
    return true;
  end;
  return trk[t].phase = PH_LIVE &
         ((trk[t].cleanup & trk[t].snoops = 0) |
          (trk[t].kind = OP_BI & trk[t].snoops = 0 & trk[t].has_data));
end;

function RepassKind(t: TrkId): OpKind;
begin
  if trk[t].phase = PH_WAIT then
    return trk[t].kind;
  elsif trk[t].kind = OP_BI then
    return OP_DATA;
  else
    return OP_CLEANUP;
  end;
end;

function NeedsSpare(k: OpKind; t: TrkId): boolean;
begin
  return k = OP_RS | (k = OP_WB & !trk[t].dead);
end;

procedure ChooseP0(var s: Stage);
var picked: boolean;
    c: Core;
begin
  ClearStage(s);
  if p4.valid then
    -- tag port taken by the P5 write of the op now in P4
    return;
  end;
  picked := false;

  -- tracker re-passes
  for t: TrkId do
    if !picked & Repass(t) then
      s.kind := RepassKind(t);
      if !(NeedsSpare(s.kind, t) & FreeUnreserved() = 0) then
        picked := true;
        s.valid := true;
        s.trk := t;
        s.line := trk[t].line;
        s.fresh := false;
        s.fwd := false;
        s.spare_valid := NeedsSpare(s.kind, t);
        if s.spare_valid then
          s.spare := FirstFreeWbb(false, 0);
        end;
        trk[t].in_pipe := true;
      end;
    end;
  end;

  -- write-back channel, a WBB only while more than the reserve is free
  for cc: Core do
    for l: Line do
      if !picked & wb_q[cc][l].valid & !wb_q[cc][l].issued &
         FreeUnreserved() > WBB_RESERVE then
        picked := true;
        s.valid := true;
        s.trk := FirstFreeWbb(false, 0);
        s.line := l;
        s.fresh := true;
        s.fwd := false;
        if wb_q[cc][l].notice then
          s.kind := OP_EN;
        else
          s.kind := OP_WB;
        end;
        s.spare_valid := s.kind = OP_WB & !wb_q[cc][l].dead;
        if s.spare_valid then
          s.spare := FirstFreeWbb(true, s.trk);
        end;
        wb_q[cc][l].issued := true;
        trk[s.trk] := NewTrk(s.kind, l, PH_ISSUE);
        trk[s.trk].in_pipe := true;
        trk[s.trk].core := cc;
        trk[s.trk].dead := wb_q[cc][l].dead;
        if s.kind = OP_WB then
          trk[s.trk].has_data := true;
          trk[s.trk].data[0] := wb_q[cc][l].data;
          trk[s.trk].data[1] := wb_q[cc][l].data;
        end;
      end;
    end;
  end;

  -- core requests, round robin
  for k: Core do
    c := (rr_core + k) % CORE_COUNT;
    if !picked & req_q[c].valid & !req_q[c].issued & !trk[c].valid &
       FreeUnreserved() > 0 then
      picked := true;
      s.valid := true;
      s.trk := c;
      s.kind := OP_RS;
      s.line := req_q[c].line;
      s.fresh := true;
      s.fwd := false;
      s.spare_valid := true;
      s.spare := FirstFreeWbb(false, 0);
      req_q[c].issued := true;
      trk[c] := NewTrk(OP_RS, req_q[c].line, PH_ISSUE);
      trk[c].in_pipe := true;
      trk[c].core := c;
      rr_core := (c + 1) % CORE_COUNT;
    end;
  end;
end;


-- No traffic for the line and no L2 holding it in M

function LineQuiet(l: Line): boolean;
begin
  return chain[l].count = 0 & !WptHit(l) &
    !(p1.valid & p1.line = l) & !(p2.valid & p2.line = l) &
    !(p3.valid & p3.line = l) & !(p4.valid & p4.line = l) &
    !(p5.valid & p5.line = l) &
    forall c: Core do
      l2[c][l].st != MESI_M & !l2[c][l].eb &
      !(l2_req[c].valid & l2_req[c].line = l) &
      !wb_q[c][l].valid & !snp_ch[c][l].valid & !snprsp_ch[c][l].valid &
      !wback_ch[c][l] & !(ack_ch[c].valid & trk[ack_ch[c].trk].line = l)
    end;
end;

function EbHolds(c: Core; l: Line): boolean;
begin
  return l2[c][l].eb & l2[c][l].eb_live &
    (wb_q[c][l].valid |
     exists t: TrkId do
       !IsMshr(t) & trk[t].valid & (trk[t].kind = OP_WB | trk[t].kind = OP_EN) &
       trk[t].line = l & trk[t].core = c &
       (trk[t].phase = PH_ISSUE | trk[t].phase = PH_WAIT | trk[t].phase = PH_PASS)
     end);
end;

function Holds(c: Core; l: Line): boolean;
begin
  return l2[c][l].st != MESI_I | EbHolds(c, l);
end;

function BiLive(l: Line): boolean;
begin
  return exists t: TrkId do
    trk[t].valid & trk[t].kind = OP_BI & trk[t].line = l & trk[t].phase = PH_LIVE
  end;
end;

function LiveCount(l: Line): 0..TRK_COUNT;
var n: 0..TRK_COUNT;
begin
  n := 0;
  for t: TrkId do
    if trk[t].valid & trk[t].line = l &
       (trk[t].phase = PH_PASS | trk[t].phase = PH_LIVE) then
      n := n + 1;
    end;
  end;
  return n;
end;

function DirtyCount(l: Line): 0..10;
var n: 0..10;
begin
  n := 0;
  for c: Core do
    if l2[c][l].st = MESI_M then n := n + 1; end;
    if EbHolds(c, l) & l2[c][l].eb_dirty then n := n + 1; end;
  end;
  for t: TrkId do
    if trk[t].valid & trk[t].line = l & trk[t].dirty & trk[t].phase = PH_LIVE then
      n := n + 1;
    end;
  end;
  if llc.valid & llc.line = l & llc.dirty then n := n + 1; end;
  return n;
end;


procedure ResetIdle();
begin
  for c: Core do
    for l: Line do
      undefine l2[c][l];
      l2[c][l].st := MESI_I;
      l2[c][l].eb := false;
      undefine wb_q[c][l];
      wb_q[c][l].valid := false;
      undefine snp_ch[c][l];
      snp_ch[c][l].valid := false;
      undefine snprsp_ch[c][l];
      snprsp_ch[c][l].valid := false;
      wback_ch[c][l] := false;
    end;
    undefine l2_req[c];
    l2_req[c].valid := false;
    undefine req_q[c];
    req_q[c].valid := false;
    undefine ack_ch[c];
    ack_ch[c].valid := false;
  end;
  undefine sf;
  sf.valid := false;
  undefine llc;
  llc.valid := false;
  undefine llc_data;
  ClearStage(p1);
  ClearStage(p2);
  ClearStage(p3);
  ClearStage(p4);
  ClearStage(p5);
  rr_core := 0;
  for t: TrkId do
    FreeTrk(t);
  end;
  for l: Line do
    undefine chain[l];
    chain[l].count := 0;
    for b: Beat do
      mem[l][b] := Current(l);
    end;
  end;
  for w: WptId do
    undefine wpt[w];
    wpt[w].valid := false;
  end;
  ops_left := BUSY_OPS;
end;

-- Any idle and consistent state. The L2s hold line held in st0 and st1 (an
-- exclusive holder alone), and the LLC way is empty or holds either line,
-- dirty only when no L2 holds it.
ruleset held: Line; st0: Mesi; st1: Mesi; llc_pick: 0..4 do
  startstate "idle slice"
  var other: Line;
  begin
    ResetIdle();
    other := 1 - held;
    l2[0][held].st := st0;
    if st0 = MESI_E | st0 = MESI_M then
      l2[1][held].st := MESI_I;
    elsif st1 = MESI_E | st1 = MESI_M then
      l2[1][held].st := MESI_I;
    else
      l2[1][held].st := st1;
    end;
    for c: Core do
      if l2[c][held].st != MESI_I then
        l2[c][held].data := Current(held);
      end;
    end;
    if l2[0][held].st != MESI_I | l2[1][held].st != MESI_I then
      sf.valid := true;
      sf.line := held;
      for c: Core do
        sf.pres[c] := l2[c][held].st != MESI_I;
      end;
      sf.excl := l2[0][held].st = MESI_E | l2[0][held].st = MESI_M;
    end;
    if l2[0][held].st = MESI_M then
      mem[held][0] := STALE;
      mem[held][1] := STALE;
    end;
    switch llc_pick
    case 1, 2:
      llc.valid := true;
      llc.line := held;
      llc.dirty := llc_pick = 2 & !sf.valid;
      for b: Beat do
        if l2[0][held].st = MESI_M then
          llc_data[b] := STALE;
        else
          llc_data[b] := Current(held);
        end;
      end;
      if llc.dirty then
        mem[held][0] := STALE;
        mem[held][1] := STALE;
      end;
    case 3, 4:
      llc.valid := true;
      llc.line := other;
      llc.dirty := llc_pick = 4;
      for b: Beat do
        llc_data[b] := Current(other);
      end;
      if llc.dirty then
        mem[other][0] := STALE;
        mem[other][1] := STALE;
      end;
    end;
  end;
end;


-- The slice, one cycle

rule "clock"
  true
==>
var issue: Stage;
    conflict: boolean;
    go: boolean;
begin
  ChooseP0(issue);
  conflict := SetConflict();

  if p5.valid then
    DoP5(p5);
  end;

  if p3.valid then
    if !DoP3(p3) then
      SquashP3(p3);
      ClearStage(p3);
    end;
  end;

  if p1.valid then
    go := DoP1(p1, conflict);
    if !go then
      ClearStage(p1);
    end;
  end;

  -- CompAck intake
  for c: Core do
    if ack_ch[c].valid then
      if !(trk[ack_ch[c].trk].valid & trk[ack_ch[c].trk].ack_wait) then
        error "CompAck for a tracker not waiting for it";
      end;
      trk[ack_ch[c].trk].ack_wait := false;
      undefine ack_ch[c];
      ack_ch[c].valid := false;
    end;
  end;

  TrackerCycle();

  p5 := p4;
  p4 := p3;
  p3 := p2;
  p2 := p1;
  p1 := issue;
end;


-- Snoop answers reach their tracker
procedure TakeSnpRsp(c: Core; l: Line);
var t: TrkId;
    a: SnpRspSlot;
begin
  a := snprsp_ch[c][l];
  t := a.trk;
  if !(trk[t].valid & trk[t].line = l & trk[t].phase = PH_LIVE & trk[t].snoops > 0) then
    error "snoop response for a tracker not collecting";
  end;
  trk[t].snoops := trk[t].snoops - 1;
  switch trk[t].kind
  case OP_RS:
    if a.has_data then
      trk[t].has_data := true;
      trk[t].data[0] := a.data;
      trk[t].data[1] := a.data;
      trk[t].dirty := a.dirty;
      trk[t].mem_write := a.dirty;
    else
      trk[t].need_mem := true;
    end;
    if !a.final_shared then
      trk[t].cleanup := true;
      trk[t].cleanup_core := c;
    end;
  case OP_BI:
    if a.has_data & a.dirty then
      trk[t].has_data := true;
      trk[t].data[0] := a.data;
      trk[t].data[1] := a.data;
      trk[t].dirty := true;
    end;
    if trk[t].snoops = 0 & !trk[t].has_data then
      Retire(t);
    end;
  else
    error "snoop response for a tracker that sent none";
  end;
  undefine snprsp_ch[c][l];
  snprsp_ch[c][l].valid := false;
end;


-- Nothing in flight anywhere
function SliceIdle(): boolean;
begin
  return !p1.valid & !p2.valid & !p3.valid & !p4.valid & !p5.valid &
    (forall t: TrkId do !trk[t].valid end) &
    (forall w: WptId do !wpt[w].valid end) &
    forall c: Core do
      !l2_req[c].valid & !req_q[c].valid & !ack_ch[c].valid &
      forall l: Line do
        !l2[c][l].eb & !wb_q[c][l].valid & !snp_ch[c][l].valid &
        !wback_ch[c][l]
      end
    end;
end;

rule "slice idle"
  ops_left < BUSY_OPS & SliceIdle()
==>
begin
  ops_left := BUSY_OPS;
end;


procedure Store(c: Core; l: Line);
begin
  NewWrite(l);
  l2[c][l].st := MESI_M;
  l2[c][l].data := Current(l);
end;


-- L2 caches, one request or eviction at a time

function L2Idle(c: Core): boolean;
begin
  return !l2_req[c].valid &
         forall l: Line do !l2[c][l].eb end;
end;

ruleset c: Core; l: Line do

  rule "L2 ReadShared"
    ops_left > 0 & l2[c][l].st = MESI_I & L2Idle(c)
  ==>
  begin
    ops_left := ops_left - 1;
    l2_req[c].valid := true;
    l2_req[c].line := l;
    req_q[c].valid := true;
    req_q[c].line := l;
    req_q[c].issued := false;
  end;

  -- A store by the L2 is taken just before its next eviction or snoop
  -- answer for the line, the only points where the slice can see it.
  ruleset dead: boolean; store: boolean do
    rule "L2 evict"
      ops_left > 0 & l2[c][l].st != MESI_I & L2Idle(c) &
      (store -> l2[c][l].st = MESI_E) &
      (dead -> (l2[c][l].st = MESI_M | store))
    ==>
    begin
      if store then
        Store(c, l);
      end;
      ops_left := ops_left - 1;
      l2[c][l].eb := true;
      l2[c][l].eb_live := true;
      l2[c][l].eb_excl := l2[c][l].st != MESI_S;
      l2[c][l].eb_dirty := l2[c][l].st = MESI_M;
      if l2[c][l].st != MESI_S then
        l2[c][l].eb_data := l2[c][l].data;
      end;
      wb_q[c][l].valid := true;
      wb_q[c][l].notice := l2[c][l].st != MESI_M;
      wb_q[c][l].dead := dead;
      wb_q[c][l].issued := false;
      if l2[c][l].st = MESI_M then
        wb_q[c][l].data := l2[c][l].data;
      end;
      l2[c][l].st := MESI_I;
      undefine l2[c][l].data;
    end;
  end;

  ruleset store: boolean do
  rule "L2 answers snoop"
    snp_ch[c][l].valid & (store -> l2[c][l].st = MESI_E)
  ==>
  var a: SnpRspSlot;
  begin
    if store then
      Store(c, l);
    end;
    undefine a;
    a.valid := true;
    a.trk := snp_ch[c][l].trk;
    a.has_data := false;
    a.dirty := false;
    a.final_shared := false;
    switch l2[c][l].st
    case MESI_E, MESI_M:
      a.has_data := true;
      a.dirty := l2[c][l].st = MESI_M;
      a.data := l2[c][l].data;
      if snp_ch[c][l].inv then
        l2[c][l].st := MESI_I;
        undefine l2[c][l].data;
      else
        a.final_shared := true;
        l2[c][l].st := MESI_S;
      end;
    case MESI_S:
      if snp_ch[c][l].inv then
        l2[c][l].st := MESI_I;
        undefine l2[c][l].data;
      else
        a.final_shared := true;
      end;
    case MESI_I:
      if l2[c][l].eb then
        l2[c][l].eb_live := false;
        if l2[c][l].eb_excl then
          a.has_data := true;
          a.dirty := l2[c][l].eb_dirty;
          a.data := l2[c][l].eb_data;
          l2[c][l].eb_dirty := false;
        end;
      end;
    end;
    snprsp_ch[c][l] := a;
    undefine snp_ch[c][l];
    snp_ch[c][l].valid := false;
    TakeSnpRsp(c, l);
  end;
  end;

  rule "L2 receives WbAck"
    wback_ch[c][l]
  ==>
  begin
    if !l2[c][l].eb then
      error "WbAck without an eviction";
    end;
    l2[c][l].eb := false;
    undefine l2[c][l].eb_excl;
    undefine l2[c][l].eb_dirty;
    undefine l2[c][l].eb_data;
    undefine l2[c][l].eb_live;
    wback_ch[c][l] := false;
  end;


end;


-- Memory

ruleset t: TrkId do
  rule "memory R"
    trk[t].valid & trk[t].ar_out
  ==>
  begin
    trk[t].ar_out := false;
    trk[t].need_mem := false;
    trk[t].has_data := true;
    trk[t].data := mem[trk[t].line];
  end;
end;

ruleset w: WptId do
  rule "memory B"
    wpt[w].valid & wpt[w].beats = 2
  ==>
  begin
    mem[wpt[w].line] := wpt[w].data;
    undefine wpt[w];
    wpt[w].valid := false;
  end;
end;


-- Properties

invariant "single writer"
  forall l: Line do forall c: Core do
    (l2[c][l].st = MESI_E | l2[c][l].st = MESI_M) ->
      forall o: Core do o = c | l2[o][l].st = MESI_I end
  end end;

invariant "valid copies hold the latest write"
  forall l: Line do forall c: Core do
    l2[c][l].st != MESI_I -> l2[c][l].data = Current(l)
  end end;

invariant "quiet line matches memory and LLC"
  forall l: Line do
    LineQuiet(l) ->
      ((llc.valid & llc.line = l -> forall b: Beat do llc_data[b] = Current(l) end) &
       (!(llc.valid & llc.line = l & llc.dirty) ->
          forall b: Beat do mem[l][b] = Current(l) end))
  end;

invariant "SF never drops a holder"
  forall l: Line do forall c: Core do
    Holds(c, l) ->
      ((sf.valid & sf.line = l & sf.pres[c]) | snp_ch[c][l].valid |
       snprsp_ch[c][l].valid | BiLive(l))
  end end;

invariant "one live tracker per line"
  forall l: Line do LiveCount(l) <= 1 end;

invariant "one dirty copy"
  forall l: Line do DirtyCount(l) <= 1 end;

liveness "the slice can always drain"
  SliceIdle();
