-- Ribadeo-HTM pipeline model

-- CONFIG picks one of four runs, because the whole model does not finish in
-- five minutes. Run 1 has three lines in two ways, so that misses need
-- victims, and no transactions. Run 2 has one line, two MSHR slots and
-- transactions. Run 3 has two lines, one slot and transactions. In these
-- runs stores, snoops and transactional loads go to line 0 only, and a store
-- waits at the port while an older load of its line may still replay.
--
-- Run 4 checks the order of held stores. It has two lines and one slot like
-- run 3 but no transactions, and stores and loads go to both lines, so a
-- store can pass a held store of the other line. Stores are also accepted
-- behind older loads of their line, and a store in S2 that finds such a load
-- waiting to replay is held until a load has been in L2, as the RTL does.
-- Run 4 with transactions does not finish in five minutes.
const
  CONFIG: 1;
  WAYS: 2;
  LINES: CONFIG = 1 ? 3 : (CONFIG = 2 ? 1 : 2);
  STORE_LINES: CONFIG = 4 ? 2 : 1;
  LOAD_HOLD: CONFIG = 4;
  SNOOP_LINES: 1;
  SLOTS: CONFIG = 2 ? 2 : 1;
  SMB_ENTRIES: 2;
  HOLD_ENTRIES: 2;
  TRANSACTIONS: CONFIG = 2 | CONFIG = 3;

type
  Way: 0..WAYS - 1;
  WayOrNone: 0..WAYS;
  Line: 0..LINES - 1;
  LineOrNone: 0..LINES;
  StoreLine: 0..STORE_LINES;
  SnoopInput: 0..2 * SNOOP_LINES;
  SlotIndex: 0..SLOTS - 1;
  SmbIndex: 0..SMB_ENTRIES - 1;
  SmbCount: 0..SMB_ENTRIES;
  HoldIndex: 0..HOLD_ENTRIES - 1;
  HoldCount: 0..HOLD_ENTRIES;
  BeatCount: 0..2;
  HomeStep: 0..2;

  TxState: enum {TX_IDLE, TX_ACTIVE, TX_COMMIT, TX_ABORTED};
  MshrPhase: enum {MP_ALLOC, MP_SEND, MP_SENT, MP_DATA, MP_FILL, MP_WAKE};
  ReqOp: enum {OP_RS, OP_RU, OP_UPG};
  -- WB_CLEAN is the clean copy of a live transaction, WB_STALE one whose
  -- transaction committed. Both are sent as WriteBackKeep.
  WbKind: enum {WB_RELEASE, WB_KEEP, WB_EVICT, WB_CLEAN, WB_STALE};
  DirState: enum {DIR_NONE, DIR_SHARER, DIR_OWNER};
  SnpStage: enum {SP_P2, SP_P3, SP_READ};
  SnpSource: enum {SRC_NONE, SRC_ARRAY, SRC_WBUF};
  -- HW_READY also covers a store held behind an older held store of its
  -- line, because the retry itself waits for those to enter the pipe.
  HoldWait: enum {HW_READY, HW_SLOT, HW_MSHR, HW_LOAD};

  CacheWay: record
    valid: boolean;
    unique: boolean;
    dirty: boolean;
    rbit: boolean;
    wbit: boolean;
    tag: Line;
    data: boolean;
  end;

  -- A load carries the value it must return, a store the value it writes.
  Access: record
    valid: boolean;
    line: Line;
    tx: boolean;
    value: boolean;
    woken: boolean;
    slot: SlotIndex;
    rsv: boolean;
    retry: boolean;
    entry: HoldIndex;
    -- loads only, in run 4: passed through the replay queue, and the held
    -- stores that are older than the load
    replayed: boolean;
    older: array [HoldIndex] of boolean;
  end;

  HeldStore: record
    valid: boolean;
    line: Line;
    tx: boolean;
    value: boolean;
    inflight: boolean;
    wait: HoldWait;
  end;

  Slot: record
    valid: boolean;
    store: boolean;
    tx: boolean;
    value: boolean;
    inflight: boolean;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    way: Way;
    phase: MshrPhase;
    op: ReqOp;
    unique: boolean;
    beats: BeatCount;
    fill: boolean;
    slots: array [SlotIndex] of Slot;
  end;

  SmbEntry: record
    valid: boolean;
    way: Way;
    tx: boolean;
    hold: boolean;
    data: boolean;
  end;

  WbEntry: record
    valid: boolean;
    line: Line;
    kind: WbKind;
    way: Way;
    filled: boolean;
    data: boolean;
    expect: boolean;
  end;

  SnpSlot: record
    valid: boolean;
    stage: SnpStage;
    inv: boolean;
    line: Line;
    way: Way;
    source: SnpSource;
    shared: boolean;
    expect: boolean;
  end;

var
  ways: array [Way] of CacheWay;
  smb: array [SmbIndex] of SmbEntry;
  ld1: Access;
  ld2: Access;
  ld2way: WayOrNone;
  ld2data: boolean;
  replay: Access;
  st1: Access;
  st2: Access;
  hold: array [HoldIndex] of HeldStore;
  snp: SnpSlot;
  mshr: Mshr;
  wb: WbEntry;
  wbrsv: boolean;
  rfbeat: boolean;
  txs: TxState;
  abortreq: boolean;
  commitnow: boolean;
  sig: array [Line] of boolean;

  -- Home node
  mem: array [Line] of boolean;
  dir: array [Line] of DirState;

  -- Reference values: in acceptance order at the core port (view), and in
  -- performing order at the cache (perf), each with its committed part.
  view: array [Line] of boolean;
  viewcommit: array [Line] of boolean;
  perf: array [Line] of boolean;
  perfcommit: array [Line] of boolean;
  readset: array [Line] of boolean;
  writeset: array [Line] of boolean;

-- Helpers

procedure clear_access(var a: Access);
begin
  a.valid := false;
  undefine a.line;
  undefine a.tx;
  undefine a.value;
  undefine a.woken;
  undefine a.slot;
  undefine a.rsv;
  undefine a.retry;
  undefine a.entry;
  undefine a.replayed;
  undefine a.older;
end;

procedure clear_hold(i: HoldIndex);
begin
  hold[i].valid := false;
  undefine hold[i].line;
  undefine hold[i].tx;
  undefine hold[i].value;
  undefine hold[i].inflight;
  undefine hold[i].wait;
end;

procedure clear_slot(var s: Slot);
begin
  s.valid := false;
  undefine s.store;
  undefine s.tx;
  undefine s.value;
  undefine s.inflight;
end;

procedure clear_mshr();
begin
  mshr.valid := false;
  undefine mshr.line;
  undefine mshr.way;
  undefine mshr.phase;
  undefine mshr.op;
  undefine mshr.unique;
  undefine mshr.beats;
  undefine mshr.fill;
  for s: SlotIndex do
    clear_slot(mshr.slots[s]);
  end;
end;

procedure clear_wb();
begin
  wb.valid := false;
  undefine wb.line;
  undefine wb.kind;
  undefine wb.way;
  undefine wb.filled;
  undefine wb.data;
  undefine wb.expect;
end;

procedure clear_snp();
begin
  snp.valid := false;
  undefine snp.stage;
  undefine snp.inv;
  undefine snp.line;
  undefine snp.way;
  undefine snp.source;
  undefine snp.shared;
  undefine snp.expect;
end;

procedure clear_smb(i: SmbIndex);
begin
  smb[i].valid := false;
  undefine smb[i].way;
  undefine smb[i].tx;
  undefine smb[i].hold;
  undefine smb[i].data;
end;

-- Keep valid merge-buffer entries at the front, oldest first
procedure compact_smb();
begin
  if !smb[0].valid & smb[1].valid then
    smb[0] := smb[1];
    clear_smb(1);
  end;
end;

-- Forget the tag and data of a way that nothing can read again. An invalid
-- way stays live while the MSHR owns it, a clean copy or snoop still has to
-- read it, or a merge-buffer entry still points at it.
procedure clear_idle_ways();
begin
  for w: Way do
    if !ways[w].valid
       & !(mshr.valid & mshr.phase != MP_ALLOC & mshr.way = w)
       & !(wb.valid & !wb.filled & wb.way = w)
       & !(snp.valid & snp.stage != SP_P2 & snp.source = SRC_ARRAY & snp.way = w)
       & !exists i: SmbIndex do smb[i].valid & smb[i].way = w end then
      undefine ways[w].tag;
      undefine ways[w].data;
    end;
  end;
end;

function smb_count(): SmbCount;
var n: SmbCount;
begin
  n := 0;
  for i: SmbIndex do
    if smb[i].valid then n := n + 1; end;
  end;
  return n;
end;

function smb_has_way(w: Way): boolean;
begin
  return exists i: SmbIndex do smb[i].valid & smb[i].way = w end;
end;

function hit_way(l: Line): WayOrNone;
begin
  for w: Way do
    if ways[w].valid & ways[w].tag = l then return w; end;
  end;
  return WAYS;
end;

function tag_way(l: Line): WayOrNone;
begin
  for w: Way do
    if !isundefined(ways[w].tag) & ways[w].tag = l then return w; end;
  end;
  return WAYS;
end;

-- Youngest buffered data for a way, else the array
function way_value(w: Way; arraydata: boolean): boolean;
begin
  if smb[1].valid & smb[1].way = w then return smb[1].data; end;
  if smb[0].valid & smb[0].way = w then return smb[0].data; end;
  return arraydata;
end;

-- A woken load waits only for woken stores. Every other store of its line was
-- accepted after the load parked, and waiting for it can deadlock once that
-- store finds the slots full and circles through the held-store buffer.
function store_ahead(ld: Access; st: Access): boolean;
begin
  return st.valid & st.line = ld.line & (st.woken | !ld.woken);
end;

-- A load that has passed through the replay queue is older than every port
-- store in S0 to S2 and waits only for the held stores in its mask. A fresh
-- load treats every held or retried store as older.
function store_before(ld: Access; st: Access; port_older: boolean): boolean;
begin
  if !st.valid | st.line != ld.line then return false; end;
  if st.woken then return true; end;
  if ld.woken then return false; end;
  if st.retry then return !ld.replayed | ld.older[st.entry]; end;
  return port_older & !ld.replayed;
end;

-- Find an older load of the line that waits to replay. A retried store is
-- younger only than the loads whose mask lacks its entry.
function load_before(st: Access; ld: Access): boolean;
begin
  if !ld.valid | ld.woken | ld.line != st.line then return false; end;
  if !ld.replayed then return false; end;
  return !st.retry | !ld.older[st.entry];
end;

procedure set_older(var ld: Access);
begin
  for i: HoldIndex do
    ld.older[i] := hold[i].valid;
  end;
end;

-- Drop freed entries from a load's mask and follow the entries when they move
procedure update_older(var ld: Access; move: boolean);
begin
  if ld.valid & !ld.woken & !isundefined(ld.older[0]) then
    for i: HoldIndex do
      ld.older[i] := ld.older[i] & hold[i].valid;
    end;
    if move then
      ld.older[0] := ld.older[HOLD_ENTRIES - 1];
      ld.older[HOLD_ENTRIES - 1] := false;
    end;
  end;
end;

function free_slot(): SlotIndex;
begin
  for s: SlotIndex do
    if !mshr.slots[s].valid then return s; end;
  end;
  error "no free slot";
end;

function has_free_slot(): boolean;
begin
  return exists s: SlotIndex do !mshr.slots[s].valid end;
end;

-- Keep slots in acceptance order, so the lowest one wakes first. Requests in
-- flight follow their slot when it moves.
procedure compact_slots();
begin
  if SLOTS > 1 & !mshr.slots[0].valid & mshr.slots[SLOTS - 1].valid then
    mshr.slots[0] := mshr.slots[SLOTS - 1];
    clear_slot(mshr.slots[SLOTS - 1]);
    if ld1.valid & ld1.woken then ld1.slot := 0; end;
    if ld2.valid & ld2.woken then ld2.slot := 0; end;
    if st1.valid & st1.woken then st1.slot := 0; end;
    if st2.valid & st2.woken then st2.slot := 0; end;
  end;
end;

procedure park(store: boolean; a: Access);
var s: SlotIndex;
begin
  compact_slots();
  s := free_slot();
  mshr.slots[s].valid := true;
  mshr.slots[s].store := store;
  mshr.slots[s].tx := a.tx;
  mshr.slots[s].value := a.value;
  mshr.slots[s].inflight := false;
end;

procedure return_slot(a: Access; done: boolean);
begin
  assert mshr.valid & mshr.slots[a.slot].valid & mshr.slots[a.slot].inflight
    "woken request without its slot";
  if done then
    clear_slot(mshr.slots[a.slot]);
  else
    mshr.slots[a.slot].inflight := false;
  end;
end;

function hold_count(): HoldCount;
var n: HoldCount;
begin
  n := 0;
  for i: HoldIndex do
    if hold[i].valid then n := n + 1; end;
  end;
  return n;
end;

-- Entries of one line keep their order of entry, so an entry below n is older
function older_held(l: Line; n: HoldCount): boolean;
begin
  return exists i: HoldIndex do i < n & hold[i].valid & hold[i].line = l end;
end;

-- Keep held stores at the front. Retries in flight follow their entry.
procedure compact_hold();
var move: boolean;
begin
  move := HOLD_ENTRIES > 1 & !hold[0].valid & hold[HOLD_ENTRIES - 1].valid;
  if LOAD_HOLD then
    update_older(ld1, move);
    update_older(ld2, move);
    update_older(replay, move);
  end;
  if move then
    hold[0] := hold[HOLD_ENTRIES - 1];
    clear_hold(HOLD_ENTRIES - 1);
    if st1.valid & st1.retry then st1.entry := 0; end;
    if st2.valid & st2.retry then st2.entry := 0; end;
  end;
end;

-- Send a store to the held-store buffer. A retry goes back to its own entry.
procedure hold_store(a: Access; wait: HoldWait);
var n: HoldIndex;
begin
  if a.retry then
    assert hold[a.entry].valid & hold[a.entry].inflight "retry without its entry";
    hold[a.entry].inflight := false;
    hold[a.entry].wait := wait;
  else
    assert hold_count() < HOLD_ENTRIES "held-store buffer overflow";
    n := hold_count();
    assert !hold[n].valid "held-store buffer out of order";
    hold[n].valid := true;
    hold[n].line := a.line;
    hold[n].tx := a.tx;
    hold[n].value := a.value;
    hold[n].inflight := false;
    hold[n].wait := wait;
  end;
end;

procedure release_hold(a: Access);
begin
  if a.retry then
    assert hold[a.entry].valid & hold[a.entry].inflight "retry without its entry";
    clear_hold(a.entry);
  end;
end;

-- Oldest held store whose event has occurred and whose older stores of the
-- line have entered the pipe, or HOLD_ENTRIES for none
function next_retry(): HoldCount;
begin
  for i: HoldIndex do
    if hold[i].valid & !hold[i].inflight & hold[i].wait = HW_READY
       & (!hold[i].tx | (!wb.valid & !wbrsv))
       & !exists j: HoldIndex do
           j < i & hold[j].valid & !hold[j].inflight & hold[j].line = hold[i].line end then
      return i;
    end;
  end;
  return HOLD_ENTRIES;
end;

function mshr_tx_busy(): boolean;
begin
  return mshr.valid & exists s: SlotIndex do mshr.slots[s].valid & mshr.slots[s].tx end;
end;

function snoop_allowed(l: Line): boolean;
begin
  -- The home never snoops a line between its data and the CompAck
  return !(mshr.valid & mshr.line = l
           & (mshr.phase = MP_DATA | mshr.phase = MP_FILL | mshr.phase = MP_WAKE));
end;

function snoop_ok(snpin: SnoopInput): boolean;
begin
  if snpin = 0 then return true; end;
  return !snp.valid & snoop_allowed((snpin - 1) % SNOOP_LINES);
end;

-- The home runs one transaction per line, so it answers neither the MSHR nor
-- the write-back buffer while its own snoop to that line is outstanding.
function home_ok(home: HomeStep): boolean;
begin
  if home = 0 then return true; end;
  if home = 2 then
    if !wb.valid then return false; end;
    if !wb.filled & wb.kind != WB_EVICT then return false; end;
    return !(snp.valid & snp.line = wb.line);
  end;
  if !mshr.valid then return false; end;
  if snp.valid & snp.line = mshr.line then return false; end;
  if mshr.phase = MP_SENT then return true; end;
  return mshr.phase = MP_DATA & mshr.beats = 1 & !rfbeat;
end;

-- Start state

startstate
begin
  for w: Way do
    ways[w].valid := false;
    undefine ways[w].unique;
    undefine ways[w].dirty;
    ways[w].rbit := false;
    ways[w].wbit := false;
    undefine ways[w].tag;
    undefine ways[w].data;
  end;
  for i: SmbIndex do
    clear_smb(i);
  end;
  clear_access(ld1);
  clear_access(ld2);
  undefine ld2way;
  undefine ld2data;
  clear_access(replay);
  clear_access(st1);
  clear_access(st2);
  for i: HoldIndex do
    clear_hold(i);
  end;
  clear_snp();
  clear_mshr();
  clear_wb();
  wbrsv := false;
  rfbeat := false;
  txs := TX_IDLE;
  abortreq := false;
  commitnow := false;
  for l: Line do
    sig[l] := false;
    mem[l] := false;
    dir[l] := DIR_NONE;
    view[l] := false;
    viewcommit[l] := false;
    perf[l] := false;
    perfcommit[l] := false;
    readset[l] := false;
    writeset[l] := false;
  end;
end;

-- One clock cycle
--
-- ldin picks the line of a new load (LINES for none) and stline that of a new
-- store (STORE_LINES for none). snpin is 0 for no snoop, 1 to SNOOP_LINES for a
-- SnpShared and above for a SnpInvalidate.
-- cmd 1 is TBEGIN, TCOMMIT or TACK as the state allows, cmd 2 is TABORT. home
-- 1 advances the MSHR's request and home 2 acknowledges the write-back buffer.

ruleset ldin: LineOrNone; stline: StoreLine; snpin: SnoopInput; cmd: 0..2; home: HomeStep do
rule "cycle"
  -- core port rules
  (txs = TX_IDLE | txs = TX_ACTIVE | (ldin = LINES & stline = STORE_LINES))
  & (ldin = LINES | (!ld1.valid & !ld2.valid & !replay.valid))
  & (ldin < STORE_LINES | ldin = LINES | txs = TX_IDLE)
  & (stline = STORE_LINES | (!st1.valid & !st2.valid & hold_count() < HOLD_ENTRIES))
  & (cmd = 0
     | (cmd = 1 & txs = TX_IDLE)
     | (cmd = 1 & txs = TX_ACTIVE & ldin = LINES
        & !(ld1.valid & ld1.tx) & !(ld2.valid & ld2.tx)
        & !(replay.valid & replay.tx)
        & !(mshr.valid & exists s: SlotIndex do
              mshr.slots[s].valid & !mshr.slots[s].store & mshr.slots[s].tx end))
     | (cmd = 1 & txs = TX_ABORTED & ldin = LINES & stline = STORE_LINES)
     | (cmd = 2 & txs = TX_ACTIVE))
  -- TACK follows the abort point at once, and at most one load, store or
  -- snoop arrives per cycle. Both only bound the state space.
  & (cmd = 1 | txs != TX_ABORTED)
  & (ldin = LINES | stline = STORE_LINES)
  & (snpin = 0 | (ldin = LINES & stline = STORE_LINES))
  & (cmd = 0 | TRANSACTIONS)
  & snoop_ok(snpin)
  & home_ok(home)
  & !(snpin != 0 & home = 1 & mshr.valid & mshr.line = (snpin - 1) % SNOOP_LINES)
==>
var
  stin: LineOrNone;
  cp: boolean;
  ap: boolean;
  live: boolean;
  detect: boolean;
  l: Line;
  w: WayOrNone;
  v: Way;

  -- snoop P2
  p2hit: WayOrNone;
  p2inv: boolean;

  -- load L2
  l2hit: WayOrNone;
  l2rset: boolean;
  value: boolean;

  -- store S2
  s2order: boolean;
  s2perform: boolean;
  s2way: WayOrNone;
  s2push: boolean;
  s2done: boolean;

  -- port and injection
  newld: Access;
  newst: Access;
  wakeld: boolean;
  wakest: boolean;
  slot: SlotIndex;
  retryentry: HoldCount;
  ldcount: 0..3;
  stcount: 0..3;
  reserved: 0..4;
  tostore: boolean;

  -- arbitration
  snpread: boolean;
  beatwrite: boolean;
  evict: boolean;
  ccread: boolean;
  allocate: boolean;
  victim: WayOrNone;
  smbwrite: WayOrNone;
  smbindex: SmbIndex;
  tagwrite: boolean;
  bankbusy: boolean;
  stallalloc: boolean;
  capacity: boolean;

  nld1: Access;
  nld2: Access;
  nld2way: WayOrNone;
  nld2data: boolean;
  nst1: Access;
  nst2: Access;
  toreplay: Access;
  tohold: Access;
  holdwait: HoldWait;
  ost1: Access;
  ost2: Access;
  ohold: array [HoldIndex] of HeldStore;
  old1: Access;
  old2: Access;
  oreplay: Access;
  oldloads: 0..2;
  older: boolean;
  wascommit: boolean;
  conflict: boolean;
begin
  stin := stline = STORE_LINES ? LINES : stline;
  ost1 := st1;
  ost2 := st2;
  ohold := hold;
  old1 := ld1;
  old2 := ld2;
  oreplay := replay;
  oldloads := (ld1.valid ? 1 : 0) + (ld2.valid ? 1 : 0);
  wascommit := txs = TX_COMMIT;
  cp := commitnow;
  ap := abortreq;
  live := (txs = TX_ACTIVE | txs = TX_COMMIT) & !cp & !ap;
  detect := false;
  capacity := false;
  clear_access(toreplay);
  clear_access(tohold);

  -- Find the snoop hit of P2
  p2hit := WAYS;
  p2inv := false;
  if snp.valid & snp.stage = SP_P2 then
    p2hit := hit_way(snp.line);
    p2inv := snp.inv;
  end;

  -- Decide the load in L2
  l2hit := WAYS;
  l2rset := false;
  if ld2.valid & ap & ld2.tx then
    if ld2.woken then return_slot(ld2, true); end;
    clear_access(ld2);
  end;

  -- Find an older load that stops the store in S2, which then takes no MSHR
  s2order := LOAD_HOLD & st2.valid & !st2.woken
             & (load_before(st2, ld2) | load_before(st2, replay) | load_before(st2, ld1));
  if ld2.valid then
    l := ld2.line;
    w := ld2way;
    if w != WAYS & !(ways[w].valid & ways[w].tag = l) then w := WAYS; end;
    if ld2.woken then
      if w != WAYS then
        l2hit := w;
      else
        return_slot(ld2, false);
        clear_access(ld2);
      end;
    elsif mshr.valid & mshr.line = l then
      if has_free_slot() then
        park(false, ld2);
      else
        toreplay := ld2;
      end;
      clear_access(ld2);
    elsif w != WAYS then
      l2hit := w;
    elsif !mshr.valid & !(st2.valid & !st2.woken & !s2order) then
      -- store S2 allocates first when both miss, see below
      mshr.valid := true;
      mshr.line := l;
      mshr.phase := MP_ALLOC;
      mshr.op := OP_RS;
      park(false, ld2);
      clear_access(ld2);
    else
      toreplay := ld2;
      clear_access(ld2);
    end;
  end;
  if l2hit != WAYS then
    value := way_value(l2hit, ld2data);
    assert value = ld2.value "load returned a value other than its latest store";
    if ld2.tx then
      l2rset := true;
      readset[ld2.line] := true;
    end;
    if ld2.woken then return_slot(ld2, true); end;
  end;

  -- Decide the snoop in P2
  if snp.valid & snp.stage = SP_P2 then
    l := snp.line;
    w := p2hit;
    snp.expect := cp ? perf[l] : perfcommit[l];
    -- ghost footprint must raise a conflict while the transaction is live
    if live & (writeset[l] | (snp.inv & readset[l])) then
      conflict := snp.inv & sig[l];
      if w != WAYS then
        if ways[w].wbit | (snp.inv & (ways[w].rbit | (l2rset & l2hit = w))) then
          conflict := true;
        end;
      end;
      assert conflict "conflicting snoop not detected";
    end;
    if w != WAYS & ways[w].wbit & !cp then
      if live then detect := true; end;
      snp.shared := false;
      if wb.valid & wb.line = l & wb.kind = WB_CLEAN then
        snp.source := SRC_WBUF;
      else
        snp.source := SRC_NONE;
      end;
      ways[w].valid := false;
      ways[w].rbit := false;
      ways[w].wbit := false;
      undefine ways[w].unique;
      undefine ways[w].dirty;
    elsif w != WAYS then
      if live & snp.inv & (ways[w].rbit | (l2rset & l2hit = w) | sig[l]) then
        detect := true;
      end;
      snp.way := w;
      snp.source := ways[w].dirty ? SRC_ARRAY : SRC_NONE;
      if snp.inv then
        snp.shared := false;
        ways[w].valid := false;
        ways[w].rbit := false;
        ways[w].wbit := false;
        undefine ways[w].unique;
        undefine ways[w].dirty;
      else
        snp.shared := true;
        ways[w].unique := false;
        ways[w].dirty := false;
      end;
    else
      if live & snp.inv & sig[l] then detect := true; end;
      snp.shared := !snp.inv & live & sig[l];
      if wb.valid & wb.line = l
         & (wb.kind = WB_RELEASE | wb.kind = WB_KEEP | wb.kind = WB_CLEAN) then
        snp.source := SRC_WBUF;
      else
        snp.source := SRC_NONE;
      end;
    end;
    if snp.source != SRC_ARRAY then undefine snp.way; end;
  end;

  -- Decide the store in S2
  s2perform := false;
  s2push := false;
  s2done := false;
  s2way := WAYS;
  if st2.valid & ap & st2.tx then
    if st2.woken then return_slot(st2, true); end;
    release_hold(st2);
    clear_access(st2);
  end;
  if st2.valid then
    l := st2.line;
    w := hit_way(l);
    -- snoop before store
    if w != WAYS & w = p2hit then
      if p2inv then w := WAYS; end;
    end;
    tostore := false;
    if w != WAYS then
      tostore := ways[w].unique & !(w = p2hit & !p2inv);
    end;
    if !st2.woken & older_held(l, st2.retry ? st2.entry : HOLD_ENTRIES) then
      tohold := st2;
      holdwait := HW_READY;
    elsif s2order then
      tohold := st2;
      holdwait := HW_LOAD;
    elsif !st2.woken & mshr.valid & mshr.line = l then
      if has_free_slot() then
        park(true, st2);
        if mshr.phase = MP_ALLOC | mshr.phase = MP_SEND then
          if mshr.op = OP_RS then mshr.op := OP_RU; end;
        end;
        s2done := true;
      else
        tohold := st2;
        holdwait := HW_SLOT;
      end;
    elsif tostore then
      s2way := w;
      if st2.tx & ways[w].dirty & !ways[w].wbit then
        if st2.rsv | (!wb.valid & !wbrsv) then
          s2push := true;
          s2perform := true;
        elsif st2.woken then
          return_slot(st2, false);
        else
          tohold := st2;
          holdwait := HW_READY;
        end;
      else
        s2perform := true;
      end;
    elsif st2.woken then
      return_slot(st2, false);
    elsif !mshr.valid then
      mshr.valid := true;
      mshr.line := l;
      if w != WAYS then
        mshr.way := w;
        mshr.phase := MP_SEND;
        mshr.op := OP_UPG;
      else
        mshr.phase := MP_ALLOC;
        mshr.op := OP_RU;
      end;
      park(true, st2);
      s2done := true;
    else
      tohold := st2;
      holdwait := HW_MSHR;
    end;
    if st2.rsv & !s2push then
      wbrsv := false;
    end;
    if tohold.valid then
      hold_store(tohold, holdwait);
    elsif s2done | s2perform then
      release_hold(st2);
    end;
  end;

  -- Perform the store into the merge buffer
  if s2perform then
    w := s2way;
    if s2push then
      if st2.rsv then wbrsv := false; end;
      wb.valid := true;
      wb.line := st2.line;
      wb.kind := WB_CLEAN;
      wb.way := w;
      wb.filled := false;
      undefine wb.data;
      wb.expect := perfcommit[st2.line];
    end;
    ways[w].dirty := true;
    if st2.tx then
      ways[w].wbit := true;
      writeset[st2.line] := true;
    end;
    perf[st2.line] := st2.value;
    if !st2.tx then perfcommit[st2.line] := st2.value; end;
    if smb[1].valid & smb[1].way = w & smb[1].tx = st2.tx then
      smb[1].data := st2.value;
    elsif smb[0].valid & smb[0].way = w & smb[0].tx = st2.tx
          & !(smb[1].valid & smb[1].way = w) then
      smb[0].data := st2.value;
    else
      assert !smb[1].valid "merge buffer overflow";
      v := smb[0].valid ? 1 : 0;
      smb[v].valid := true;
      smb[v].way := w;
      smb[v].tx := st2.tx;
      smb[v].hold := s2push | (wb.valid & !wb.filled & wb.way = w);
      smb[v].data := st2.value;
    end;
    if st2.woken then return_slot(st2, true); end;
  end;
  if s2done | s2perform then clear_access(st2); end;
  if tohold.valid then clear_access(st2); end;
  if st2.valid & st2.woken & !s2perform then clear_access(st2); end;

  -- Choose a victim for the MSHR
  allocate := false;
  victim := WAYS;
  if mshr.valid & mshr.phase = MP_ALLOC & !st1.valid then
    for x: Way do
      if victim = WAYS & !ways[x].wbit & !ways[x].valid
         & !(wb.valid & !wb.filled & wb.way = x) then
        victim := x;
      end;
    end;
    for x: Way do
      if victim = WAYS & !ways[x].wbit
         & !(wb.valid & !wb.filled & wb.way = x) then
        victim := x;
      end;
    end;
    if victim = WAYS & forall x: Way do ways[x].wbit end then
      if live then
        detect := true;
        capacity := true;
      end;
    end;
    -- eviction yields to hits of the same cycle
    if victim != WAYS & (victim = l2hit | victim = s2way | victim = p2hit) then
      victim := WAYS;
    end;
    if victim != WAYS then
      assert !ways[victim].wbit "write-set line chosen as victim";
      allocate := true;
    end;
  end;

  -- Arbitrate the line-read port and the bank
  snpread := false;
  if snp.valid & (snp.stage = SP_P3 | snp.stage = SP_READ) & snp.source = SRC_ARRAY then
    snpread := !smb_has_way(snp.way);
  end;
  beatwrite := rfbeat & !snpread;
  evict := false;
  if allocate & ways[victim].valid then
    if snpread | beatwrite | smb_has_way(victim) then
      allocate := false;
    elsif (ways[victim].dirty | !ways[victim].rbit) & (wb.valid | wbrsv) then
      allocate := false;
    else
      evict := true;
    end;
  end;
  ccread := false;
  if wb.valid & !wb.filled & !snpread & !beatwrite & !evict then
    ccread := !exists i: SmbIndex do smb[i].valid & smb[i].way = wb.way & !smb[i].hold end;
  end;
  tagwrite := allocate;
  bankbusy := snpread | (beatwrite & mshr.beats = 0) | evict | ccread;

  -- Pick one merge-buffer write
  smbwrite := WAYS;
  if !bankbusy then
    for i: SmbIndex do
      if smbwrite = WAYS & smb[i].valid & !smb[i].hold
         & !(i = 1 & smb[0].valid & smb[0].way = smb[1].way) then
        smbwrite := smb[i].way;
        smbindex := i;
      end;
    end;
  end;

  -- Write the merge-buffer entry
  if smbwrite != WAYS then
    ways[smbwrite].data := smb[smbindex].data;
    clear_smb(smbindex);
    compact_smb();
  end;

  -- Write a refill beat
  if beatwrite then
    if mshr.beats = 0 then
      ways[mshr.way].data := mshr.fill;
    end;
    mshr.beats := mshr.beats + 1;
    rfbeat := false;
    if mshr.beats = 2 then
      mshr.phase := MP_FILL;
      undefine mshr.fill;
    end;
  end;

  -- Read the clean copy
  if ccread then
    wb.data := ways[wb.way].data;
    assert wb.data = wb.expect "clean copy read after a transactional write";
    wb.filled := true;
    undefine wb.expect;
    for i: SmbIndex do
      if smb[i].valid & smb[i].way = wb.way then smb[i].hold := false; end;
    end;
  end;

  -- Serve the snoop line read
  if snp.valid & (snp.stage = SP_P3 | snp.stage = SP_READ) then
    if snp.source = SRC_ARRAY & snpread then
      assert !(ways[snp.way].valid & ways[snp.way].wbit) "snoop read a write-set line";
      value := ways[snp.way].data;
      assert value = snp.expect "snoop data is not the committed value";
      mem[snp.line] := value;
      dir[snp.line] := snp.shared ? DIR_SHARER : DIR_NONE;
      clear_snp();
    elsif snp.source = SRC_WBUF then
      assert wb.valid & wb.line = snp.line "snoop lost its write-back entry";
      if wb.filled then
        assert wb.data = snp.expect "snoop data from the write-back buffer is stale";
        mem[snp.line] := wb.data;
        dir[snp.line] := snp.shared ? DIR_SHARER : DIR_NONE;
        clear_snp();
      else
        snp.stage := SP_READ;
      end;
    elsif snp.source = SRC_NONE then
      dir[snp.line] := snp.shared ? DIR_SHARER : DIR_NONE;
      clear_snp();
    else
      snp.stage := SP_READ;
    end;
  end;

  -- Allocate the victim
  if allocate then
    v := victim;
    if ways[v].valid then
      l := ways[v].tag;
      assert way_value(v, ways[v].data) = perfcommit[l] "victim holds a stale value";
      if ways[v].rbit then sig[l] := true; end;
      if ways[v].dirty | !ways[v].rbit then
        wb.valid := true;
        wb.line := l;
        wb.kind := ways[v].dirty ? (ways[v].rbit ? WB_KEEP : WB_RELEASE) : WB_EVICT;
        undefine wb.way;
        wb.filled := true;
        if ways[v].dirty then wb.data := ways[v].data; else undefine wb.data; end;
        undefine wb.expect;
      end;
    end;
    ways[v].valid := false;
    ways[v].rbit := false;
    ways[v].wbit := false;
    undefine ways[v].unique;
    undefine ways[v].dirty;
    ways[v].tag := mshr.line;
    undefine ways[v].data;
    mshr.way := v;
    mshr.phase := MP_SEND;
  end;

  -- Send the MSHR request
  if mshr.valid & mshr.phase = MP_SEND & !allocate then
    if !(wb.valid & wb.line = mshr.line) then
      mshr.phase := MP_SENT;
    end;
  end;

  -- Fill the line
  if mshr.valid & mshr.phase = MP_FILL & !beatwrite then
    v := mshr.way;
    ways[v].valid := true;
    ways[v].unique := mshr.unique;
    ways[v].dirty := false;
    ways[v].rbit := live & sig[mshr.line];
    ways[v].wbit := false;
    mshr.phase := MP_WAKE;
  end;

  -- Accept home responses
  if home = 1 then
    l := mshr.line;
    if mshr.phase = MP_SENT & mshr.op = OP_UPG & dir[l] = DIR_SHARER then
      assert ways[mshr.way].valid & ways[mshr.way].tag = l "UpgradeGrant without a shared copy";
      ways[mshr.way].unique := true;
      dir[l] := DIR_OWNER;
      mshr.unique := true;
      mshr.phase := MP_WAKE;
    elsif mshr.phase = MP_SENT then
      if mshr.op = OP_UPG then
        assert !ways[mshr.way].valid "upgrade data over a valid line";
      end;
      -- ReadShared is always granted S
      mshr.unique := mshr.op != OP_RS;
      dir[l] := mshr.unique ? DIR_OWNER : DIR_SHARER;
      mshr.fill := mem[l];
      mshr.beats := 0;
      mshr.phase := MP_DATA;
      rfbeat := true;
    else
      rfbeat := true;
    end;
  end;
  if home = 2 then
    l := wb.line;
    if wb.kind != WB_EVICT & dir[l] = DIR_OWNER then
      mem[l] := wb.data;
      if wb.kind = WB_RELEASE then dir[l] := DIR_NONE; end;
    elsif wb.kind = WB_EVICT then
      dir[l] := DIR_NONE;
    end;
    clear_wb();
  end;

  -- Offer one wake-up, or finish the MSHR
  wakeld := false;
  wakest := false;
  if mshr.valid & mshr.phase = MP_WAKE then
    compact_slots();
    if forall s: SlotIndex do !mshr.slots[s].valid end then
      clear_mshr();
    elsif !ways[mshr.way].valid & !exists s: SlotIndex do
            mshr.slots[s].valid & mshr.slots[s].inflight end then
      -- the line was lost after the CompAck, so it is requested again
      mshr.phase := MP_SEND;
      mshr.op := (exists s: SlotIndex do mshr.slots[s].valid & mshr.slots[s].store end)
                 ? OP_RU : OP_RS;
    else
      for s: SlotIndex do
        -- Only loads pass an older slot in flight, because a woken request that
        -- fails goes back to its slot and must not be overtaken.
        if !wakeld & !wakest & mshr.slots[s].valid & !mshr.slots[s].inflight
           & !exists t: SlotIndex do t < s & mshr.slots[t].valid & !mshr.slots[t].inflight end
           & !exists t: SlotIndex do
               t < s & mshr.slots[t].valid & mshr.slots[t].inflight
               & (mshr.slots[t].store | mshr.slots[s].store) end then
          if mshr.slots[s].store & !mshr.unique then
            -- wake nothing behind a store while the grant is shared
            if !exists t: SlotIndex do mshr.slots[t].valid & mshr.slots[t].inflight end then
              mshr.phase := MP_SEND;
              mshr.op := OP_UPG;
            end;
          elsif mshr.slots[s].store then
            if smb_count() + (st1.valid ? 1 : 0) + (st2.valid ? 1 : 0) < SMB_ENTRIES then
              wakest := true;
              slot := s;
            end;
          else
            wakeld := true;
            slot := s;
          end;
        end;
      end;
    end;
  end;

  -- Accept a store into S0
  clear_access(newst);
  retryentry := next_retry();
  stcount := (ost1.valid ? 1 : 0) + (ost2.valid ? 1 : 0);
  reserved := smb_count() + stcount;
  if wakest then
    newst.valid := true;
    newst.line := mshr.line;
    newst.tx := mshr.slots[slot].tx;
    newst.value := mshr.slots[slot].value;
    newst.woken := true;
    newst.slot := slot;
    newst.rsv := false;
    newst.retry := false;
    mshr.slots[slot].inflight := true;
  elsif retryentry != HOLD_ENTRIES & !tohold.valid & reserved < SMB_ENTRIES then
    newst.valid := true;
    newst.line := hold[retryentry].line;
    newst.tx := hold[retryentry].tx;
    newst.value := hold[retryentry].value;
    newst.woken := false;
    undefine newst.slot;
    newst.rsv := false;
    newst.retry := true;
    newst.entry := retryentry;
    hold[retryentry].inflight := true;
  elsif stin != LINES & hold_count() < HOLD_ENTRIES & stcount = 0 & reserved < SMB_ENTRIES
        & (txs = TX_IDLE | txs = TX_ACTIVE)
        & (LOAD_HOLD
           | (!(old1.valid & !old1.woken & old1.line = stin)
              & !(old2.valid & !old2.woken & old2.line = stin)
              & !(oreplay.valid & oreplay.line = stin))) then
    -- In runs 1 to 3 an older load to the line that may still replay keeps
    -- the store at the port, so that the store cannot pass it.
    if txs = TX_ACTIVE & (wb.valid | wbrsv) then
      -- a transactional store needs a write-back reservation
    else
      l := stin;
      newst.valid := true;
      newst.line := l;
      newst.tx := txs = TX_ACTIVE;
      newst.value := !view[l];
      newst.woken := false;
      undefine newst.slot;
      newst.rsv := newst.tx;
      newst.retry := false;
      if newst.tx then wbrsv := true; end;
      view[l] := newst.value;
      if !newst.tx then viewcommit[l] := newst.value; end;
    end;
  end;

  -- Move the load in L1 to L2
  clear_access(nld2);
  undefine nld2way;
  undefine nld2data;
  if ld1.valid & ap & ld1.tx then
    if ld1.woken then return_slot(ld1, true); end;
    clear_access(ld1);
  end;
  if ld1.valid then
    l := ld1.line;
    -- same-hart stores in S0 to S2 and the held-store buffer
    if LOAD_HOLD then
      if !ld1.woken & !ld1.replayed then set_older(ld1); end;
      older := store_before(ld1, newst, false) | store_before(ld1, ost1, false)
               | store_before(ld1, ost2, true)
               | (!ld1.woken & exists i: HoldIndex do
                    hold[i].valid & hold[i].line = l & (!ld1.replayed | ld1.older[i]) end);
    else
      older := store_ahead(ld1, newst) | store_ahead(ld1, ost1)
               | store_ahead(ld1, ost2)
               | (!ld1.woken & exists i: HoldIndex do ohold[i].valid & ohold[i].line = l end);
    end;
    if bankbusy | smbwrite != WAYS | tagwrite | older then
      if ld1.woken then
        return_slot(ld1, false);
      else
        assert !toreplay.valid "replay queue overflow";
        toreplay := ld1;
      end;
    else
      nld2 := ld1;
      nld2way := tag_way(l);
      if nld2way != WAYS then
        if isundefined(ways[nld2way].data) then
          undefine nld2data;
        else
          nld2data := ways[nld2way].data;
        end;
      end;
    end;
  end;

  -- Accept a load into L0
  clear_access(newld);
  ldcount := oldloads;
  if wakeld then
    newld.valid := true;
    newld.line := mshr.line;
    newld.tx := mshr.slots[slot].tx;
    newld.value := mshr.slots[slot].value;
    newld.woken := true;
    newld.slot := slot;
    undefine newld.rsv;
    mshr.slots[slot].inflight := true;
  elsif replay.valid then
    newld := replay;
    clear_access(replay);
  elsif ldin != LINES & !toreplay.valid & ldcount = 0 & (txs = TX_IDLE | txs = TX_ACTIVE) then
    l := ldin;
    newld.valid := true;
    newld.line := l;
    newld.tx := txs = TX_ACTIVE;
    -- a store accepted in the same cycle is ordered first
    newld.value := view[l];
    newld.woken := false;
    undefine newld.slot;
    undefine newld.rsv;
    if LOAD_HOLD then newld.replayed := false; end;
  end;
  if toreplay.valid then
    assert !replay.valid "replay queue overflow";
    replay := toreplay;
    if LOAD_HOLD then replay.replayed := true; end;
  end;

  -- Advance the snoop pipe
  if snp.valid & snp.stage = SP_P2 then
    snp.stage := SP_P3;
  end;
  if snpin != 0 then
    snp.valid := true;
    snp.stage := SP_P2;
    snp.inv := snpin > SNOOP_LINES;
    snp.line := (snpin - 1) % SNOOP_LINES;
  end;

  -- Set the R bit of the load hit
  if l2rset & ways[l2hit].valid then
    ways[l2hit].rbit := true;
  end;

  -- Advance the pipes
  ld2 := nld2;
  if isundefined(nld2way) then undefine ld2way; else ld2way := nld2way; end;
  if isundefined(nld2data) then undefine ld2data; else ld2data := nld2data; end;
  ld1 := newld;
  st2 := st1;
  st1 := newst;

  -- Flash commit or abort
  if cp then
    for x: Way do
      ways[x].rbit := false;
      ways[x].wbit := false;
    end;
    for i: SmbIndex do
      if smb[i].valid then smb[i].tx := false; end;
    end;
    if wb.valid & wb.kind = WB_CLEAN then wb.kind := WB_STALE; end;
    for y: Line do
      sig[y] := false;
      viewcommit[y] := view[y];
      perfcommit[y] := perf[y];
      readset[y] := false;
      writeset[y] := false;
    end;
    txs := TX_IDLE;
    commitnow := false;
  end;
  if ap then
    for x: Way do
      if ways[x].wbit then
        ways[x].valid := false;
        undefine ways[x].unique;
        undefine ways[x].dirty;
      end;
      ways[x].rbit := false;
      ways[x].wbit := false;
    end;
    for i: SmbIndex do
      if smb[i].valid & smb[i].tx then clear_smb(i); end;
    end;
    compact_smb();

    -- The clean copy now holds the current line, so it answers snoops and a
    -- later commit must not mark it stale.
    if wb.valid & wb.kind = WB_CLEAN then wb.kind := WB_KEEP; end;
    for s: SlotIndex do
      if mshr.valid & mshr.slots[s].valid & mshr.slots[s].tx & !mshr.slots[s].inflight then
        clear_slot(mshr.slots[s]);
      end;
    end;
    if replay.valid & replay.tx then clear_access(replay); end;
    for i: HoldIndex do
      if hold[i].valid & hold[i].tx & !hold[i].inflight then clear_hold(i); end;
    end;
    if ld1.valid & ld1.tx then
      if ld1.woken then return_slot(ld1, true); end;
      clear_access(ld1);
    end;
    if st1.valid & st1.tx then
      if st1.woken then return_slot(st1, true); end;
      release_hold(st1);
      clear_access(st1);
    end;
    if st2.valid & st2.tx then
      if st2.woken then return_slot(st2, true); end;
      release_hold(st2);
      clear_access(st2);
    end;
    wbrsv := (st1.valid & st1.rsv) | (st2.valid & st2.rsv);
    for y: Line do
      sig[y] := false;
      view[y] := viewcommit[y];
      perf[y] := perfcommit[y];
      readset[y] := false;
      writeset[y] := false;
    end;
    txs := TX_ABORTED;
    abortreq := false;
    commitnow := false;
  end;

  -- Accept the command
  if cmd = 1 & txs = TX_IDLE & !cp then
    txs := TX_ACTIVE;
  elsif cmd = 1 & txs = TX_ACTIVE & !ap then
    txs := TX_COMMIT;
  elsif cmd = 1 & txs = TX_ABORTED & !ap then
    txs := TX_IDLE;
  elsif cmd = 2 & txs = TX_ACTIVE & !ap then
    detect := true;
  end;

  -- Register the abort request
  if detect & !ap & !cp & (txs = TX_ACTIVE | txs = TX_COMMIT) then
    abortreq := true;
  end;

  -- Decide the commit point for the next cycle
  if wascommit & txs = TX_COMMIT & !cp & !ap & !abortreq
     & !(st1.valid & st1.tx) & !(st2.valid & st2.tx)
     & !exists i: HoldIndex do hold[i].valid & hold[i].tx end
     & !mshr_tx_busy() then
    commitnow := true;
  end;

  -- Wake held stores whose event has occurred
  compact_hold();
  for i: HoldIndex do
    if hold[i].valid & !hold[i].inflight then
      if hold[i].wait = HW_SLOT
         & (!mshr.valid | mshr.line != hold[i].line | has_free_slot()) then
        hold[i].wait := HW_READY;
      elsif hold[i].wait = HW_MSHR & !mshr.valid then
        hold[i].wait := HW_READY;
      elsif hold[i].wait = HW_LOAD & (old2.valid | ap) then
        hold[i].wait := HW_READY;
      end;
    end;
  end;

  clear_idle_ways();
end;
end;

-- Invariants

invariant "a line is never valid in two ways"
  forall x: Way do forall y: Way do
    (x != y & ways[x].valid & ways[y].valid) -> ways[x].tag != ways[y].tag
  end end;

invariant "valid lines hold the latest performed value"
  forall x: Way do
    ways[x].valid ->
      (way_value(x, ways[x].data) = perf[ways[x].tag]
       & (!ways[x].wbit -> perf[ways[x].tag] = perfcommit[ways[x].tag]))
  end;

invariant "write bits only in a live transaction"
  forall x: Way do
    ways[x].wbit -> (ways[x].valid & ways[x].dirty & ways[x].unique
                     & (txs = TX_ACTIVE | txs = TX_COMMIT))
  end;

invariant "held merge-buffer entries wait for their clean copy"
  forall i: SmbIndex do
    (smb[i].valid & smb[i].hold) ->
      (wb.valid & !wb.filled & wb.way = smb[i].way)
  end;

invariant "memory is current when the cache holds no newer copy"
  forall y: Line do
    (!exists x: Way do ways[x].valid & ways[x].tag = y & ways[x].dirty end
     & !exists i: SmbIndex do smb[i].valid & ways[smb[i].way].tag = y end
     & !(wb.valid & wb.line = y & wb.kind != WB_EVICT)
     & !(snp.valid & snp.line = y))
    -> mem[y] = perfcommit[y]
  end;

invariant "aborted transaction leaves no value behind"
  txs = TX_ABORTED ->
    forall y: Line do perf[y] = perfcommit[y] & view[y] = viewcommit[y] end;

liveness "every request drains"
  !ld1.valid & !ld2.valid & !replay.valid & !st1.valid & !st2.valid & hold_count() = 0
  & !mshr.valid & !wb.valid & !snp.valid & smb_count() = 0;
