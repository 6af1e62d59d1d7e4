-- Slice coherence protocol at message level, three L2s and two lines sharing one SF way and one LLC way

const
  CORE_COUNT: 3;
  LINE_COUNT: 2;
  CHAIN_DEPTH: 6;
  BUSY_OPS: 3;

  -- Data is tracked as freshness. A copy is CURRENT when it holds the latest
  -- write of its line, and every new write ages all other copies to STALE.
  STALE: 0;
  CURRENT: 1;

type
  Core: scalarset(CORE_COUNT);
  Line: scalarset(LINE_COUNT);
  Value: 0..1;
  ChainCount: 0..CHAIN_DEPTH;
  ChainIndex: 0..CHAIN_DEPTH-1;
  SnoopCount: 0..CORE_COUNT;

  Mesi: enum { MESI_I, MESI_S, MESI_E, MESI_M };
  ReqOp: enum { REQ_RS, REQ_RU, REQ_UPG, REQ_AMO };
  Kind: enum { K_MSHR, K_WBB, K_BI, K_VIC, K_IO };
  Phase: enum { PH_WAIT, PH_LIVE, PH_DRAIN };
  TrkOp: enum { OP_RS, OP_RU, OP_UPG, OP_AMO, OP_IO, OP_WB, OP_EN, OP_BI, OP_VIC };

  -- core is defined only for K_MSHR and K_WBB
  TrkRef: record
    kind: Kind;
    core: Core;
  end;

  Tracker: record
    active: boolean;
    phase: Phase;
    op: TrkOp;
    operand: Value;
    wb_dirty: boolean;
    dead: boolean;
    stash: boolean;
    snoops: SnoopCount;
    from_owner: boolean;
    need_mem: boolean;
    has_data: boolean;
    data: Value;
    dirty: boolean;
    grant: Mesi;
    upgrade: boolean;
    rsp_dirty: boolean;
    responded: boolean;
    ack_wait: boolean;
    mem_write: boolean;
    llc_write: boolean;
    cleanup: boolean;
    cleanup_core: Core;
  end;

  L2Line: record
    st: Mesi;
    data: Value;
    pending: boolean;
    op: ReqOp;
    eb: boolean;
    eb_excl: boolean;
    eb_dirty: boolean;
    eb_data: Value;
    eb_live: boolean;
  end;

  ReqSlot: record
    valid: boolean;
    op: ReqOp;
  end;

  WbSlot: record
    valid: boolean;
    notice: boolean;
    dirty: boolean;
    dead: boolean;
    data: Value;
  end;

  SnpSlot: record
    valid: boolean;
    inv: boolean;
    trk: TrkRef;
  end;

  SnpRspSlot: record
    valid: boolean;
    trk: TrkRef;
    has_data: boolean;
    dirty: boolean;
    final_shared: boolean;
    data: Value;
  end;

  RspSlot: record
    valid: boolean;
    grant: boolean;
    dirty: boolean;
    trk: TrkRef;
  end;

  DatSlot: record
    valid: boolean;
    atomic: boolean;
    state: Mesi;
    data: Value;
    trk: TrkRef;
  end;

  AckSlot: record
    valid: boolean;
    trk: TrkRef;
  end;

  IoSlot: record
    valid: boolean;
    line: Line;
    stash: boolean;
  end;

  SfEntry: record
    valid: boolean;
    line: Line;
    pres: array [Core] of boolean;
    excl: boolean;
  end;

  LlcEntry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Value;
    busy: boolean;
  end;

  WptEntry: record
    valid: boolean;
    data: Value;
  end;

  Chain: record
    count: ChainCount;
    entry: array [ChainIndex] of TrkRef;
  end;

var
  -- L2 side
  l2: array [Core] of array [Line] of L2Line;

  -- channels, one slot per core and line
  req_ch: array [Core] of array [Line] of ReqSlot;
  wb_ch: array [Core] of array [Line] of WbSlot;
  snp_ch: array [Core] of array [Line] of SnpSlot;
  snprsp_ch: array [Core] of array [Line] of SnpRspSlot;
  rsp_ch: array [Core] of array [Line] of RspSlot;
  dat_ch: array [Core] of array [Line] of DatSlot;
  ack_ch: array [Core] of array [Line] of AckSlot;
  io_ch: IoSlot;
  io_busy: boolean;

  -- slice
  sf: SfEntry;
  llc: LlcEntry;
  mshr: array [Core] of array [Line] of Tracker;
  wbb: array [Core] of array [Line] of Tracker;
  bi: array [Line] of Tracker;
  vic: array [Line] of Tracker;
  iot: array [Line] of Tracker;
  chain: array [Line] of Chain;

  -- memory
  mem: array [Line] of Value;
  wpt: array [Line] of WptEntry;

  -- operations the L2s and the I/O master may still start before the slice
  -- is next idle
  ops_left: 0..BUSY_OPS;


-- Tracker references

function SfHit(l: Line): boolean;
begin
  return sf.valid & sf.line = l;
end;

function LlcHit(l: Line): boolean;
begin
  return llc.valid & llc.line = l;
end;

function MshrRef(c: Core): TrkRef;
var r: TrkRef;
begin
  r.kind := K_MSHR;
  r.core := c;
  return r;
end;

function WbbRef(c: Core): TrkRef;
var r: TrkRef;
begin
  r.kind := K_WBB;
  r.core := c;
  return r;
end;

function PlainRef(k: Kind): TrkRef;
var r: TrkRef;
begin
  undefine r;
  r.kind := k;
  return r;
end;

function SameRef(a: TrkRef; b: TrkRef): boolean;
begin
  if a.kind != b.kind then
    return false;
  end;
  if a.kind = K_MSHR | a.kind = K_WBB then
    return a.core = b.core;
  end;
  return true;
end;

function GetTrk(r: TrkRef; l: Line): Tracker;
begin
  switch r.kind
  case K_MSHR: return mshr[r.core][l];
  case K_WBB: return wbb[r.core][l];
  case K_BI: return bi[l];
  case K_VIC: return vic[l];
  else return iot[l];
  end;
end;

procedure SetTrk(r: TrkRef; l: Line; t: Tracker);
begin
  switch r.kind
  case K_MSHR: mshr[r.core][l] := t;
  case K_WBB: wbb[r.core][l] := t;
  case K_BI: bi[l] := t;
  case K_VIC: vic[l] := t;
  else iot[l] := t;
  end;
end;

function NewTracker(op: TrkOp; ph: Phase): Tracker;
var t: Tracker;
begin
  clear t;
  undefine t.operand;
  undefine t.data;
  undefine t.grant;
  undefine t.cleanup_core;
  t.active := true;
  t.op := op;
  t.phase := ph;
  return t;
end;

procedure FreeTracker(var t: Tracker);
begin
  undefine t;
  t.active := false;
end;


-- A new write of l ages every other copy

procedure Age(var v: Value);
begin
  if !isundefined(v) then
    v := STALE;
  end;
end;

procedure AgeTracker(var t: Tracker);
begin
  if t.active then
    Age(t.operand);
    Age(t.data);
  end;
end;

procedure NewWrite(l: Line);
begin
  for c: Core do
    Age(l2[c][l].data);
    Age(l2[c][l].eb_data);
    Age(wb_ch[c][l].data);
    Age(snprsp_ch[c][l].data);
    Age(dat_ch[c][l].data);
    AgeTracker(mshr[c][l]);
    AgeTracker(wbb[c][l]);
  end;
  AgeTracker(bi[l]);
  AgeTracker(vic[l]);
  AgeTracker(iot[l]);
  if LlcHit(l) then
    Age(llc.data);
  end;
  mem[l] := STALE;
  Age(wpt[l].data);
end;


-- Chains

procedure ChainAppend(l: Line; r: TrkRef);
begin
  assert chain[l].count < CHAIN_DEPTH "chain overflow";
  chain[l].entry[chain[l].count] := r;
  chain[l].count := chain[l].count + 1;
end;

procedure ChainRemove(l: Line; r: TrkRef);
var found: boolean;
begin
  found := false;
  for i: ChainIndex do
    if i < chain[l].count then
      if !found & SameRef(chain[l].entry[i], r) then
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
procedure ChainInsert(l: Line; r: TrkRef);
var pos: ChainCount;
    found: boolean;
    t: Tracker;
begin
  assert chain[l].count < CHAIN_DEPTH "chain overflow";
  pos := chain[l].count;
  found := false;
  for i: ChainIndex do
    if !found & i < chain[l].count then
      t := GetTrk(chain[l].entry[i], l);
      if t.phase = PH_WAIT then
        found := true;
        pos := i;
      end;
    end;
  end;
  for i: ChainIndex do
    if CHAIN_DEPTH - 1 - i > pos & CHAIN_DEPTH - 1 - i <= chain[l].count then
      chain[l].entry[CHAIN_DEPTH - 1 - i] := chain[l].entry[CHAIN_DEPTH - 2 - i];
    end;
  end;
  chain[l].entry[pos] := r;
  chain[l].count := chain[l].count + 1;
end;


-- Directory helpers

function PresCount(): SnoopCount;
var n: SnoopCount;
begin
  n := 0;
  for c: Core do
    if sf.pres[c] then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure SfFree();
begin
  undefine sf;
  sf.valid := false;
end;

-- An SF way is busy while a read tracker that installed or updated it is live
function SfBusy(): boolean;
begin
  return exists c: Core do
    mshr[c][sf.line].active & mshr[c][sf.line].phase = PH_LIVE &
    (mshr[c][sf.line].op = OP_RS | mshr[c][sf.line].op = OP_RU |
     mshr[c][sf.line].op = OP_UPG)
  end;
end;

function SfWayFor(l: Line): boolean;
begin
  if SfHit(l) | !sf.valid then
    return true;
  end;
  return !SfBusy() & !bi[sf.line].active;
end;

function LlcWayFor(l: Line): boolean;
begin
  if LlcHit(l) | !llc.valid then
    return true;
  end;
  return !llc.busy & (!llc.dirty | !vic[llc.line].active);
end;

procedure SendSnoop(c: Core; l: Line; inv: boolean; r: TrkRef);
begin
  if snp_ch[c][l].valid | snprsp_ch[c][l].valid then
    error "second snoop to one core and line";
  end;
  snp_ch[c][l].valid := true;
  snp_ch[c][l].inv := inv;
  snp_ch[c][l].trk := r;
end;

-- Take the SF way for l, back-invalidating the line that holds it
procedure SfInstall(l: Line);
var victim: Line;
    t: Tracker;
begin
  if SfHit(l) then
    return;
  end;
  if sf.valid then
    victim := sf.line;
    assert !bi[victim].active "back-invalidation tracker in use";
    t := NewTracker(OP_BI, PH_LIVE);
    for c: Core do
      if sf.pres[c] then
        SendSnoop(c, victim, true, PlainRef(K_BI));
        t.snoops := t.snoops + 1;
      end;
    end;
    bi[victim] := t;
    ChainInsert(victim, PlainRef(K_BI));
  end;
  sf.valid := true;
  sf.line := l;
  for c: Core do
    sf.pres[c] := false;
  end;
  sf.excl := false;
end;

-- Take the LLC way for l. A dirty victim goes to memory from a WBB.
procedure LlcAllocate(l: Line; dirty: boolean; d: Value; busy: boolean);
var t: Tracker;
begin
  if llc.valid & llc.line != l & llc.dirty then
    assert !vic[llc.line].active "victim tracker in use";
    t := NewTracker(OP_VIC, PH_DRAIN);
    t.has_data := true;
    t.data := llc.data;
    t.dirty := true;
    t.mem_write := true;
    vic[llc.line] := t;
    ChainInsert(llc.line, PlainRef(K_VIC));
  end;
  llc.valid := true;
  llc.line := l;
  llc.dirty := dirty;
  llc.busy := busy;
  if busy then
    undefine llc.data;
  else
    llc.data := d;
  end;
end;

procedure LlcInvalidate();
begin
  undefine llc;
  llc.valid := false;
  llc.busy := false;
end;


-- Retirement and progress

procedure Retire(r: TrkRef; l: Line);
var t: Tracker;
begin
  ChainRemove(l, r);
  t := GetTrk(r, l);
  if t.op = OP_IO then
    io_busy := false;
  end;
  FreeTracker(t);
  SetTrk(r, l, t);
end;

procedure SendDat(c: Core; l: Line; atomic: boolean; st: Mesi; d: Value);
begin
  if dat_ch[c][l].valid then
    error "second DAT to one core and line";
  end;
  dat_ch[c][l].valid := true;
  dat_ch[c][l].atomic := atomic;
  dat_ch[c][l].state := st;
  dat_ch[c][l].data := d;
  dat_ch[c][l].trk := MshrRef(c);
end;

procedure SendRsp(c: Core; l: Line; grant: boolean; dirty: boolean; r: TrkRef);
begin
  if rsp_ch[c][l].valid then
    error "second RSP to one core and line";
  end;
  rsp_ch[c][l].valid := true;
  rsp_ch[c][l].grant := grant;
  rsp_ch[c][l].dirty := dirty;
  rsp_ch[c][l].trk := r;
end;

-- Respond, complete and retire whatever the tracker's state allows
procedure Advance(r: TrkRef; l: Line);
var t: Tracker;
    done: boolean;
begin
  t := GetTrk(r, l);
  done := false;
  switch t.op
  case OP_RS, OP_RU, OP_UPG:
    if !t.responded & t.snoops = 0 & (t.upgrade | t.has_data) then
      if t.upgrade then
        SendRsp(r.core, l, true, t.rsp_dirty, r);
        t.dirty := false;
      else
        if t.op != OP_RS then
          if t.dirty then
            t.grant := MESI_M;
          else
            t.grant := MESI_E;
          end;
        end;
        SendDat(r.core, l, false, t.grant, t.data);
        if t.grant = MESI_M then
          t.dirty := false;
        end;
      end;
      t.responded := true;
      t.ack_wait := true;
      undefine t.grant;
      if !t.mem_write then
        undefine t.data;
      end;
    end;
    done := t.responded & !t.ack_wait & !t.mem_write & !t.cleanup;
  case OP_AMO:
    if !t.responded & t.snoops = 0 & t.has_data then
      assert t.data = CURRENT "atomic read a stale value";
      SendDat(r.core, l, true, MESI_I, t.data);
      NewWrite(l);
      t.data := CURRENT;
      t.dirty := true;
      t.responded := true;
      if t.llc_write then
        llc.data := t.data;
        llc.dirty := true;
        llc.busy := false;
        t.llc_write := false;
        t.dirty := false;
        undefine t.data;
      else
        t.mem_write := true;
      end;
    end;
    done := t.responded & !t.mem_write;
  case OP_IO:
    if !t.responded & t.snoops = 0 then
      NewWrite(l);
      t.has_data := true;
      t.data := CURRENT;
      t.dirty := true;
      t.responded := true;
      if t.llc_write then
        llc.data := t.data;
        llc.dirty := true;
        llc.busy := false;
        t.llc_write := false;
        t.dirty := false;
        undefine t.data;
      else
        t.mem_write := true;
      end;
    end;
    done := t.responded & !t.mem_write;
  case OP_BI:
    done := (t.phase = PH_LIVE & t.snoops = 0 & !(t.has_data & t.dirty)) |
            (t.phase = PH_DRAIN & !t.mem_write);
  case OP_WB, OP_EN, OP_VIC:
    done := t.phase = PH_DRAIN & !t.mem_write;
  end;
  SetTrk(r, l, t);
  if done then
    Retire(r, l);
  end;
end;


-- Passes. Each one writes the final SF and LLC state of its operation.

procedure PassRead(c: Core; l: Line; fwd: boolean; fwd_data: Value);
var t: Tracker;
    owner: boolean;
    others: SnoopCount;
begin
  t := mshr[c][l];
  t.phase := PH_LIVE;
  SfInstall(l);

  if t.op = OP_UPG & sf.pres[c] then
    -- Upgrade from a sharer still in presence
    assert !sf.excl "upgrade from a core while another holds X";
    for o: Core do
      if o != c & sf.pres[o] then
        SendSnoop(o, l, true, MshrRef(c));
        t.snoops := t.snoops + 1;
      end;
      sf.pres[o] := (o = c);
    end;
    sf.excl := true;
    t.upgrade := true;
    t.rsp_dirty := LlcHit(l) & llc.dirty;
    t.dirty := t.rsp_dirty;
    if LlcHit(l) then
      llc.dirty := false;
    end;
    mshr[c][l] := t;
    return;
  end;

  if sf.pres[c] then
    error "read from a core already in presence";
  end;
  owner := sf.excl;

  if t.op = OP_RS then
    if owner then
      for o: Core do
        if sf.pres[o] then
          SendSnoop(o, l, false, MshrRef(c));
          t.snoops := t.snoops + 1;
        end;
      end;
      t.from_owner := true;
      t.grant := MESI_S;
      sf.excl := false;
      if LlcHit(l) then
        assert !llc.dirty & !llc.busy "X owner with a dirty or busy LLC copy";
        LlcInvalidate();
      end;
    elsif PresCount() = 0 then
      sf.excl := true;
      if LlcHit(l) then
        t.has_data := true;
        t.data := llc.data;
        if llc.dirty then
          t.grant := MESI_M;
          t.dirty := true;
          llc.dirty := false;
        else
          t.grant := MESI_E;
        end;
      elsif fwd then
        t.has_data := true;
        t.data := fwd_data;
        t.grant := MESI_E;
      else
        t.need_mem := true;
        t.grant := MESI_E;
      end;
    else
      t.grant := MESI_S;
      if LlcHit(l) then
        t.has_data := true;
        t.data := llc.data;
      elsif fwd then
        t.has_data := true;
        t.data := fwd_data;
      else
        t.need_mem := true;
      end;
    end;
    sf.pres[c] := true;
  else
    -- ReadUnique, and Upgrade from a core no longer in presence
    others := 0;
    for o: Core do
      if sf.pres[o] then
        SendSnoop(o, l, true, MshrRef(c));
        others := others + 1;
      end;
      sf.pres[o] := (o = c);
    end;
    t.snoops := others;
    if owner then
      t.from_owner := true;
    elsif LlcHit(l) then
      t.has_data := true;
      t.data := llc.data;
      t.dirty := llc.dirty;
      llc.dirty := false;
    elsif fwd then
      t.has_data := true;
      t.data := fwd_data;
    else
      t.need_mem := true;
    end;
    sf.excl := true;
  end;
  mshr[c][l] := t;
end;

procedure PassAtomic(c: Core; l: Line);
var t: Tracker;
begin
  t := mshr[c][l];
  t.phase := PH_LIVE;
  if SfHit(l) then
    if sf.pres[c] then
      error "atomic from a core in presence";
    end;
    for o: Core do
      if sf.pres[o] then
        SendSnoop(o, l, true, MshrRef(c));
        t.snoops := t.snoops + 1;
      end;
    end;
    t.from_owner := sf.excl;
    SfFree();
  end;
  if !t.from_owner then
    if LlcHit(l) then
      t.has_data := true;
      t.data := llc.data;
      t.dirty := llc.dirty;
    else
      t.need_mem := true;
    end;
  end;
  LlcAllocate(l, true, 0, true);
  t.llc_write := true;
  mshr[c][l] := t;
end;

procedure PassIo(l: Line);
var t: Tracker;
begin
  t := iot[l];
  t.phase := PH_LIVE;
  if SfHit(l) then
    for o: Core do
      if sf.pres[o] then
        SendSnoop(o, l, true, PlainRef(K_IO));
        t.snoops := t.snoops + 1;
      end;
    end;
    SfFree();
  end;
  if LlcHit(l) | t.stash then
    LlcAllocate(l, true, 0, true);
    t.llc_write := true;
  end;
  iot[l] := t;
end;

procedure PassWriteBack(c: Core; l: Line);
var t: Tracker;
begin
  t := wbb[c][l];
  SendRsp(c, l, false, false, WbbRef(c));

  if !(SfHit(l) & sf.pres[c]) then
    -- stale, a snoop took the line from this core
    assert !(t.op = OP_WB & t.wb_dirty & l2[c][l].eb_dirty) "stale write-back dropped owed dirty data";
    FreeTracker(t);
    wbb[c][l] := t;
    ChainRemove(l, WbbRef(c));
    return;
  end;

  sf.pres[c] := false;
  if PresCount() = 0 then
    SfFree();
  end;

  if t.op = OP_WB then
    if LlcHit(l) then
      llc.data := t.operand;
      llc.dirty := llc.dirty | t.wb_dirty;
    elsif !t.dead then
      LlcAllocate(l, t.wb_dirty, t.operand, false);
    elsif t.wb_dirty then
      if !llc.valid then
        LlcAllocate(l, true, t.operand, false);
      else
        t.phase := PH_DRAIN;
        t.has_data := true;
        t.data := t.operand;
        t.dirty := true;
        t.mem_write := true;
        wbb[c][l] := t;
        return;
      end;
    end;
  end;
  FreeTracker(t);
  wbb[c][l] := t;
  ChainRemove(l, WbbRef(c));
end;

function CanPass(r: TrkRef; l: Line): boolean;
var t: Tracker;
begin
  t := GetTrk(r, l);
  switch t.op
  case OP_RS, OP_RU, OP_UPG:
    return SfWayFor(l);
  case OP_AMO:
    return LlcWayFor(l);
  case OP_IO:
    return !t.stash | LlcWayFor(l);
  case OP_WB:
    if !(SfHit(l) & sf.pres[r.core]) | LlcHit(l) | t.dead then
      return true;
    end;
    return LlcWayFor(l);
  else
    return true;
  end;
end;

procedure DoPass(r: TrkRef; l: Line; fwd: boolean; fwd_data: Value);
var t: Tracker;
begin
  t := GetTrk(r, l);
  switch t.op
  case OP_RS, OP_RU, OP_UPG:
    PassRead(r.core, l, fwd, fwd_data);
  case OP_AMO:
    PassAtomic(r.core, l);
  case OP_IO:
    PassIo(l);
  case OP_WB, OP_EN:
    PassWriteBack(r.core, l);
    return;
  else
    error "pass for a tracker kind that has none";
  end;
  Advance(r, l);
end;

-- A new operation passes at once on an idle line, forwards from a lone
-- draining WBB, or waits at the tail of the line's chain.
function Forwardable(r: TrkRef; l: Line): boolean;
var t: Tracker;
    head: Tracker;
begin
  t := GetTrk(r, l);
  if !(t.op = OP_RS | t.op = OP_RU) | chain[l].count != 1 then
    return false;
  end;
  head := GetTrk(chain[l].entry[0], l);
  return head.phase = PH_DRAIN & head.has_data;
end;

function CanAccept(r: TrkRef; l: Line): boolean;
begin
  if chain[l].count = 0 | Forwardable(r, l) then
    return CanPass(r, l);
  end;
  return true;
end;

procedure Accept(r: TrkRef; l: Line);
var head: Tracker;
begin
  if chain[l].count = 0 then
    ChainAppend(l, r);
    DoPass(r, l, false, 0);
  elsif Forwardable(r, l) then
    head := GetTrk(chain[l].entry[0], l);
    ChainAppend(l, r);
    DoPass(r, l, true, head.data);
  else
    ChainAppend(l, r);
  end;
end;

-- Count of live trackers on a line
function LiveCount(l: Line): 0..20;
var n: 0..20;
begin
  n := 0;
  for c: Core do
    if mshr[c][l].active & mshr[c][l].phase = PH_LIVE then n := n + 1; end;
    if wbb[c][l].active & wbb[c][l].phase = PH_LIVE then n := n + 1; end;
  end;
  if bi[l].active & bi[l].phase = PH_LIVE then n := n + 1; end;
  if vic[l].active & vic[l].phase = PH_LIVE then n := n + 1; end;
  if iot[l].active & iot[l].phase = PH_LIVE then n := n + 1; end;
  return n;
end;

-- An eviction buffer holds the line until its WB has passed
function EbHolds(c: Core; l: Line): boolean;
begin
  return l2[c][l].eb & l2[c][l].eb_live &
         (wb_ch[c][l].valid | (wbb[c][l].active & wbb[c][l].phase = PH_WAIT));
end;

function EbOwes(c: Core; l: Line): boolean;
begin
  return EbHolds(c, l) & l2[c][l].eb_dirty;
end;

function Holds(c: Core; l: Line): boolean;
begin
  return l2[c][l].st != MESI_I | EbHolds(c, l);
end;

function TrkDirty(t: Tracker): 0..1;
begin
  if t.active & t.phase != PH_DRAIN & t.dirty then
    return 1;
  end;
  return 0;
end;

-- Dirty copies outside the memory port and outside draining WBBs
function DirtyCount(l: Line): 0..30;
var n: 0..30;
begin
  n := 0;
  for c: Core do
    if l2[c][l].st = MESI_M then n := n + 1; end;
    if EbOwes(c, l) then n := n + 1; end;
    if dat_ch[c][l].valid then
      if dat_ch[c][l].state = MESI_M then n := n + 1; end;
    end;
    if rsp_ch[c][l].valid then
      if rsp_ch[c][l].grant & rsp_ch[c][l].dirty then n := n + 1; end;
    end;
    n := n + TrkDirty(mshr[c][l]) + TrkDirty(wbb[c][l]);
  end;
  n := n + TrkDirty(bi[l]) + TrkDirty(vic[l]) + TrkDirty(iot[l]);
  if LlcHit(l) & llc.dirty & !llc.busy then n := n + 1; end;
  return n;
end;


function LineQuiet(l: Line): boolean;
begin
  return chain[l].count = 0 & !wpt[l].valid &
    !(io_ch.valid & io_ch.line = l) &
    forall c: Core do
      l2[c][l].st != MESI_M & !l2[c][l].eb & !l2[c][l].pending &
      !req_ch[c][l].valid & !wb_ch[c][l].valid & !snp_ch[c][l].valid &
      !snprsp_ch[c][l].valid & !rsp_ch[c][l].valid & !dat_ch[c][l].valid &
      !ack_ch[c][l].valid
    end;
end;


function TrkAt(l: Line; i: ChainIndex): Tracker;
begin
  return GetTrk(chain[l].entry[i], l);
end;

function WaitingAt(l: Line; i: ChainIndex): boolean;
var t: Tracker;
begin
  if i >= chain[l].count then
    return false;
  end;
  t := TrkAt(l, i);
  return t.phase = PH_WAIT;
end;

function NeedsMemRead(l: Line; i: ChainIndex): boolean;
var t: Tracker;
begin
  if i >= chain[l].count then
    return false;
  end;
  t := TrkAt(l, i);
  return t.need_mem;
end;

-- Writes of one line leave for memory in chain order
function NeedsMemWrite(l: Line; i: ChainIndex): boolean;
var t: Tracker;
    u: Tracker;
begin
  if i >= chain[l].count then
    return false;
  end;
  t := TrkAt(l, i);
  if !(t.mem_write & t.snoops = 0) then
    return false;
  end;
  for j: ChainIndex do
    if j < i then
      u := TrkAt(l, j);
      if u.mem_write then
        return false;
      end;
    end;
  end;
  return true;
end;

function NeedsCleanup(l: Line; i: ChainIndex): boolean;
var t: Tracker;
begin
  if i >= chain[l].count then
    return false;
  end;
  t := TrkAt(l, i);
  return t.cleanup & t.snoops = 0;
end;


procedure ResetIdle();
begin
  for c: Core do
    for l: Line do
      undefine l2[c][l];
      l2[c][l].st := MESI_I;
      l2[c][l].pending := false;
      l2[c][l].eb := false;
      undefine req_ch[c][l];
      req_ch[c][l].valid := false;
      undefine wb_ch[c][l];
      wb_ch[c][l].valid := false;
      undefine snp_ch[c][l];
      snp_ch[c][l].valid := false;
      undefine snprsp_ch[c][l];
      snprsp_ch[c][l].valid := false;
      undefine rsp_ch[c][l];
      rsp_ch[c][l].valid := false;
      undefine dat_ch[c][l];
      dat_ch[c][l].valid := false;
      undefine ack_ch[c][l];
      ack_ch[c][l].valid := false;
      FreeTracker(mshr[c][l]);
      FreeTracker(wbb[c][l]);
    end;
  end;
  for l: Line do
    mem[l] := CURRENT;
    undefine wpt[l];
    wpt[l].valid := false;
    FreeTracker(bi[l]);
    FreeTracker(vic[l]);
    FreeTracker(iot[l]);
    undefine chain[l];
    chain[l].count := 0;
  end;
  undefine io_ch;
  io_ch.valid := false;
  io_busy := false;
  SfFree();
  LlcInvalidate();
  ops_left := BUSY_OPS;
end;

-- Any idle and consistent state. Line held has the holders of the pattern
-- (none, one to three sharers, one E or one M). The LLC way is empty or holds
-- either line, dirty only for a line that no L2 holds.
ruleset held: Line; pattern: 0..5; llc_pick: 0..4 do
  startstate "idle slice"
  var n: 0..CORE_COUNT;
      other: Line;
  begin
    ResetIdle();
    for l: Line do
      if l != held then
        other := l;
      end;
    end;
    n := 0;
    for c: Core do
      if (pattern >= 1 & pattern <= 3 & n < pattern) then
        l2[c][held].st := MESI_S;
      elsif pattern = 4 & n = 0 then
        l2[c][held].st := MESI_E;
      elsif pattern = 5 & n = 0 then
        l2[c][held].st := MESI_M;
      end;
      if l2[c][held].st != MESI_I then
        l2[c][held].data := CURRENT;
      end;
      n := n + 1;
    end;
    if pattern != 0 then
      sf.valid := true;
      sf.line := held;
      for c: Core do
        sf.pres[c] := l2[c][held].st != MESI_I;
      end;
      sf.excl := pattern >= 4;
    end;
    if pattern = 5 then
      mem[held] := STALE;
    end;
    switch llc_pick
    case 1, 2:
      llc.valid := true;
      llc.line := held;
      llc.dirty := llc_pick = 2 & pattern = 0;
      if pattern = 5 then
        llc.data := STALE;
      else
        llc.data := CURRENT;
      end;
      if llc.dirty then
        mem[held] := STALE;
      end;
    case 3, 4:
      llc.valid := true;
      llc.line := other;
      llc.dirty := llc_pick = 4;
      llc.data := CURRENT;
      if llc.dirty then
        mem[other] := STALE;
      end;
    end;
  end;
end;


-- Nothing in flight anywhere
function SliceIdle(): boolean;
begin
  return !io_busy &
    forall l: Line do
      chain[l].count = 0 & !wpt[l].valid &
      forall c: Core do
        !l2[c][l].pending & !l2[c][l].eb & !req_ch[c][l].valid &
        !wb_ch[c][l].valid & !snp_ch[c][l].valid & !rsp_ch[c][l].valid &
        !dat_ch[c][l].valid
      end
    end;
end;

-- Slice intake

procedure TakeReq(c: Core; l: Line);
var t: Tracker;
begin
  switch req_ch[c][l].op
  case REQ_RS: t := NewTracker(OP_RS, PH_WAIT);
  case REQ_RU: t := NewTracker(OP_RU, PH_WAIT);
  case REQ_UPG: t := NewTracker(OP_UPG, PH_WAIT);
  case REQ_AMO:
    t := NewTracker(OP_AMO, PH_WAIT);
  end;
  mshr[c][l] := t;
  if CanAccept(MshrRef(c), l) then
    undefine req_ch[c][l];
    req_ch[c][l].valid := false;
    Accept(MshrRef(c), l);
  else
    FreeTracker(mshr[c][l]);
  end;
end;

procedure TakeWb(c: Core; l: Line);
var t: Tracker;
begin
  if wb_ch[c][l].notice then
    t := NewTracker(OP_EN, PH_WAIT);
  else
    t := NewTracker(OP_WB, PH_WAIT);
    t.operand := wb_ch[c][l].data;
    t.wb_dirty := wb_ch[c][l].dirty;
    t.dead := wb_ch[c][l].dead;
  end;
  wbb[c][l] := t;
  if CanAccept(WbbRef(c), l) then
    undefine wb_ch[c][l];
    wb_ch[c][l].valid := false;
    Accept(WbbRef(c), l);
  else
    FreeTracker(wbb[c][l]);
  end;
end;

procedure TakeSnpRsp(c: Core; l: Line);
var r: TrkRef;
    a: SnpRspSlot;
    t: Tracker;
begin
  a := snprsp_ch[c][l];
  r := a.trk;
  t := GetTrk(r, l);
  if !(t.active & t.phase = PH_LIVE & t.snoops > 0) then
    error "snoop response for a tracker not collecting";
  end;
  t.snoops := t.snoops - 1;
  switch t.op
  case OP_RS:
    if a.has_data then
      t.has_data := true;
      t.data := a.data;
      t.dirty := a.dirty;
      t.mem_write := a.dirty;
    else
      t.need_mem := true;
    end;
    if !a.final_shared then
      t.cleanup := true;
      t.cleanup_core := c;
    end;
  case OP_RU, OP_UPG, OP_AMO:
    if t.from_owner then
      if a.has_data then
        t.has_data := true;
        t.data := a.data;
        t.dirty := a.dirty;
      else
        t.need_mem := true;
      end;
    elsif a.has_data & a.dirty then
      error "dirty snoop data from a core that was not the owner";
    end;
    if a.final_shared then
      error "SnpInvalidate answered with a shared copy";
    end;
  case OP_IO:
    if a.final_shared then
      error "SnpInvalidate answered with a shared copy";
    end;
  case OP_BI:
    if a.final_shared then
      error "SnpInvalidate answered with a shared copy";
    end;
    if a.has_data & a.dirty then
      if t.has_data & t.dirty then
        error "two dirty answers to one back-invalidation";
      end;
      t.has_data := true;
      t.data := a.data;
      t.dirty := true;
    end;
  else
    error "snoop response for a tracker that sent none";
  end;
  SetTrk(r, l, t);
  undefine snprsp_ch[c][l];
  snprsp_ch[c][l].valid := false;
  Advance(r, l);
end;

procedure TakeAck(c: Core; l: Line);
var r: TrkRef;
    t: Tracker;
begin
  r := ack_ch[c][l].trk;
  t := GetTrk(r, l);
  if !(t.active & t.phase = PH_LIVE & t.ack_wait) then
    error "CompAck for a tracker not waiting for it";
  end;
  t.ack_wait := false;
  SetTrk(r, l, t);
  undefine ack_ch[c][l];
  ack_ch[c][l].valid := false;
  Advance(r, l);
end;

procedure TakeIo(l: Line);
var t: Tracker;
begin
  t := NewTracker(OP_IO, PH_WAIT);
  t.stash := io_ch.stash;
  iot[l] := t;
  if CanAccept(PlainRef(K_IO), l) then
    undefine io_ch;
    io_ch.valid := false;
    Accept(PlainRef(K_IO), l);
  else
    FreeTracker(iot[l]);
  end;
end;


-- L2 caches

-- An L2 has one request or eviction per line at a time
function Idle(c: Core; l: Line): boolean;
begin
  return !l2[c][l].pending & !l2[c][l].eb;
end;

ruleset c: Core; l: Line do

  ruleset op: ReqOp do
    rule "L2 request"
      ops_left > 0 & Idle(c, l) &
      (op = REQ_UPG -> l2[c][l].st = MESI_S) &
      (op != REQ_UPG -> l2[c][l].st = MESI_I)
    ==>
    begin
      ops_left := ops_left - 1;
      l2[c][l].pending := true;
      l2[c][l].op := op;
      req_ch[c][l].valid := true;
      req_ch[c][l].op := op;
      if !mshr[c][l].active then
        TakeReq(c, l);
      end;
    end;
  end;

  rule "L2 store"
    (l2[c][l].st = MESI_E | l2[c][l].st = MESI_M) & !l2[c][l].pending
  ==>
  begin
    NewWrite(l);
    l2[c][l].st := MESI_M;
    l2[c][l].data := CURRENT;
  end;

  ruleset notice: boolean; dead: boolean do
    rule "L2 evict"
      ops_left > 0 & l2[c][l].st != MESI_I & Idle(c, l) &
      (notice -> (!dead & l2[c][l].st != MESI_M))
    ==>
    begin
      ops_left := ops_left - 1;
      l2[c][l].eb := true;
      l2[c][l].eb_live := true;
      l2[c][l].eb_excl := l2[c][l].st != MESI_S;
      l2[c][l].eb_dirty := l2[c][l].st = MESI_M;
      if l2[c][l].st != MESI_S then
        l2[c][l].eb_data := l2[c][l].data;
      end;
      wb_ch[c][l].valid := true;
      wb_ch[c][l].notice := notice;
      wb_ch[c][l].dirty := l2[c][l].st = MESI_M;
      wb_ch[c][l].dead := dead;
      if !notice then
        wb_ch[c][l].data := l2[c][l].data;
      end;
      l2[c][l].st := MESI_I;
      undefine l2[c][l].data;
      if !wbb[c][l].active then
        TakeWb(c, l);
      end;
    end;
  end;

  rule "L2 answers snoop"
    snp_ch[c][l].valid
  ==>
  var a: SnpRspSlot;
  begin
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
      end;
      if l2[c][l].eb & l2[c][l].eb_excl then
        a.has_data := true;
        a.dirty := l2[c][l].eb_dirty;
        a.data := l2[c][l].eb_data;
        l2[c][l].eb_dirty := false;
      end;
    end;
    snprsp_ch[c][l] := a;
    undefine snp_ch[c][l];
    snp_ch[c][l].valid := false;
    TakeSnpRsp(c, l);
  end;

  rule "L2 receives DAT"
    dat_ch[c][l].valid
  ==>
  begin
    if !l2[c][l].pending then
      error "DAT without a request";
    end;
    if dat_ch[c][l].atomic then
      if l2[c][l].op != REQ_AMO then
        error "atomic DAT for another request";
      end;
    else
      if l2[c][l].op = REQ_AMO then
        error "read DAT for an atomic";
      end;
      if l2[c][l].op != REQ_RS & dat_ch[c][l].state = MESI_S then
        error "shared grant for an exclusive request";
      end;
      if ack_ch[c][l].valid then
        error "second CompAck in flight";
      end;
      assert dat_ch[c][l].data = CURRENT "read returned a stale value";
      l2[c][l].st := dat_ch[c][l].state;
      l2[c][l].data := dat_ch[c][l].data;
      ack_ch[c][l].valid := true;
      ack_ch[c][l].trk := dat_ch[c][l].trk;
    end;
    l2[c][l].pending := false;
    undefine l2[c][l].op;
    undefine dat_ch[c][l];
    dat_ch[c][l].valid := false;
    if ack_ch[c][l].valid then
      TakeAck(c, l);
    end;
  end;

  rule "L2 receives RSP"
    rsp_ch[c][l].valid
  ==>
  begin
    if rsp_ch[c][l].grant then
      if !(l2[c][l].pending & l2[c][l].op = REQ_UPG & l2[c][l].st = MESI_S) then
        error "UpgradeGrant to a core that is not an upgrading sharer";
      end;
      if ack_ch[c][l].valid then
        error "second CompAck in flight";
      end;
      if rsp_ch[c][l].dirty then
        l2[c][l].st := MESI_M;
      else
        l2[c][l].st := MESI_E;
      end;
      l2[c][l].pending := false;
      undefine l2[c][l].op;
      ack_ch[c][l].valid := true;
      ack_ch[c][l].trk := rsp_ch[c][l].trk;
      undefine rsp_ch[c][l];
      rsp_ch[c][l].valid := false;
      TakeAck(c, l);
      return;
    else
      if !l2[c][l].eb then
        error "WbAck without an eviction";
      end;
      l2[c][l].eb := false;
      undefine l2[c][l].eb_excl;
      undefine l2[c][l].eb_dirty;
      undefine l2[c][l].eb_data;
      undefine l2[c][l].eb_live;
    end;
    undefine rsp_ch[c][l];
    rsp_ch[c][l].valid := false;
  end;

end;


-- I/O master, one coherent line write at a time

ruleset l: Line; stash: boolean do
  rule "I/O write"
    ops_left > 0 & !io_busy
  ==>
  begin
    ops_left := ops_left - 1;
    io_busy := true;
    io_ch.valid := true;
    io_ch.line := l;
    io_ch.stash := stash;
    if !iot[l].active then
      TakeIo(l);
    end;
  end;
end;


rule "slice idle"
  ops_left < BUSY_OPS & SliceIdle()
==>
begin
  ops_left := BUSY_OPS;
end;


-- Requests the slice could not take when they were sent

ruleset c: Core; l: Line do
  rule "slice takes REQ"
    req_ch[c][l].valid & !mshr[c][l].active
  ==>
  begin
    TakeReq(c, l);
  end;

  rule "slice takes WB"
    wb_ch[c][l].valid & !wbb[c][l].active
  ==>
  begin
    TakeWb(c, l);
  end;
end;

ruleset l: Line do
  rule "slice takes I/O write"
    io_ch.valid & io_ch.line = l & !iot[l].active
  ==>
  begin
    TakeIo(l);
  end;
end;


-- Tracker work after the first pass

ruleset l: Line do

  rule "woken tracker passes"
    WaitingAt(l, 0) & CanPass(chain[l].entry[0], l)
  ==>
  begin
    DoPass(chain[l].entry[0], l, false, 0);
  end;

  ruleset i: ChainIndex do
    rule "memory read"
      !wpt[l].valid & NeedsMemRead(l, i)
    ==>
    var r: TrkRef;
        t: Tracker;
    begin
      r := chain[l].entry[i];
      t := GetTrk(r, l);
      t.need_mem := false;
      t.has_data := true;
      t.data := mem[l];
      t.dirty := false;
      SetTrk(r, l, t);
      Advance(r, l);
    end;

    rule "memory write"
      !wpt[l].valid & NeedsMemWrite(l, i)
    ==>
    var r: TrkRef;
        t: Tracker;
    begin
      r := chain[l].entry[i];
      t := GetTrk(r, l);
      wpt[l].valid := true;
      wpt[l].data := t.data;
      t.mem_write := false;
      t.dirty := false;
      undefine t.data;
      SetTrk(r, l, t);
      Advance(r, l);
    end;

    rule "cleanup pass"
      NeedsCleanup(l, i)
    ==>
    var r: TrkRef;
        t: Tracker;
    begin
      r := chain[l].entry[i];
      t := GetTrk(r, l);
      if !SfHit(l) then
        error "cleanup pass without the SF entry";
      end;
      sf.pres[t.cleanup_core] := false;
      t.cleanup := false;
      undefine t.cleanup_core;
      SetTrk(r, l, t);
      Advance(r, l);
    end;
  end;

  rule "back-invalidation data pass"
    bi[l].active & bi[l].phase = PH_LIVE & bi[l].snoops = 0 &
    bi[l].has_data & bi[l].dirty
  ==>
  begin
    if LlcHit(l) then
      llc.data := bi[l].data;
      llc.dirty := true;
      Retire(PlainRef(K_BI), l);
    elsif !llc.valid then
      LlcAllocate(l, true, bi[l].data, false);
      Retire(PlainRef(K_BI), l);
    else
      bi[l].phase := PH_DRAIN;
      bi[l].mem_write := true;
    end;
  end;

  rule "memory B"
    wpt[l].valid
  ==>
  begin
    mem[l] := wpt[l].data;
    undefine wpt[l];
    wpt[l].valid := false;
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
    l2[c][l].st != MESI_I -> l2[c][l].data = CURRENT
  end end;

invariant "quiet line matches memory and LLC"
  forall l: Line do
    LineQuiet(l) ->
      ((LlcHit(l) -> llc.data = CURRENT) &
       (!(LlcHit(l) & llc.dirty) -> mem[l] = CURRENT))
  end;

invariant "SF never drops a holder"
  forall l: Line do forall c: Core do
    Holds(c, l) ->
      ((SfHit(l) & sf.pres[c]) | snp_ch[c][l].valid | snprsp_ch[c][l].valid |
       (bi[l].active & bi[l].phase = PH_LIVE))
  end end;

invariant "one live tracker per line"
  forall l: Line do LiveCount(l) <= 1 end;

invariant "one dirty copy"
  forall l: Line do DirtyCount(l) <= 1 end;

invariant "X owner alone with a clean LLC copy"
  sf.valid & sf.excl ->
    (PresCount() = 1 &
     (LlcHit(sf.line) & !llc.busy -> !llc.dirty))
  ;

liveness "the slice can always drain"
  SliceIdle();
