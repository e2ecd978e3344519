-- Ribadeo-HTM coherence message model

-- TWO_LINES gives the model the required two lines. With CUT_DOWN also set it
-- is the two-line run of make model, which must finish in five minutes, so
-- each cache has one request at a time (a read or one write-back entry, never
-- both), read-set lines are never evicted, so the signature stays empty, and
-- TABORT is not issued. make model-full runs two lines without these cuts,
-- which also checks false signature hits, and make model-bounded runs them to
-- a fixed depth. The one-line run of make model keeps every behaviour.
--
-- BACK_TO_BACK starts the next transaction in the step that commits or aborts
-- the last one. A cache between transactions takes every message exactly as
-- one whose transaction has touched nothing yet, so this drops the idle copies
-- of those states and no order of events. It is on in make model as well,
-- because one line without it runs past five minutes on a loaded machine.
-- make model-full also runs one line with it off.
--
-- SHORT_STEPS hands a write-back to an idle home in the step that pushes it,
-- and delivers a refill or UpgradeGrant in the step that the home sends it.
-- Both drop intermediate states but no outcome that the properties can see.
const
  TWO_LINES: false;
  CUT_DOWN: false;
  CACHES: 3;
  LINES: TWO_LINES ? 2 : 1;
  WB_SLOTS: CUT_DOWN ? 1 : 2;
  BACK_TO_BACK: true;
  SHORT_STEPS: TWO_LINES;
  ONE_REQUEST: CUT_DOWN;
  READ_SET_EVICTIONS: !CUT_DOWN;
  EXPLICIT_ABORTS: !CUT_DOWN;

type
  Cache: scalarset(CACHES);
  Line: scalarset(LINES);
  -- Data is tracked by age, not value: the committed value, an older one, or
  -- the speculative value of a write set.
  Val: enum {D_CUR, D_OLD, D_SPEC};
  WbIndex: 0..WB_SLOTS - 1;
  WbCount: 0..WB_SLOTS;

  LineState: enum {LI, LS, LE, LM};
  TxState: enum {IDLE, ACTIVE};
  ReadOp: enum {OP_NONE, OP_RS, OP_RU, OP_UPG};
  MshrState: enum {MS_FREE, MS_WAIT_WB, MS_PENDING};
  Access: enum {ACC_NONE, ACC_LOAD, ACC_STORE};
  -- WB_CLEAN is a clean copy of a live transaction, WB_STALE one whose
  -- transaction committed. Both are sent as WriteBackKeep.
  WbKind: enum {WB_RELEASE, WB_KEEP, WB_EVICT, WB_CLEAN, WB_STALE};
  SnpOp: enum {SNP_NONE, SNP_SHARED, SNP_INV};
  DirState: enum {DIR_NONE, DIR_SHARER, DIR_OWNER};
  HomePhase: enum {PH_SNOOP, PH_ACK};

  CacheLine: record
    state: LineState;
    data: Val;
    rbit: boolean;
    wbit: boolean;
  end;

  Mshr: record
    state: MshrState;
    op: ReadOp;
    acc: Access;
    tx: boolean;
    lost: boolean;
  end;

  WbEntry: record
    kind: WbKind;
    data: Val;
  end;

  Refill: record
    valid: boolean;
    unique: boolean;
    data: Val;
  end;

  HomeLine: record
    mem: Val;
    dir: array [Cache] of DirState;
    busy: boolean;
    requester: Cache;
    op: ReadOp;
    phase: HomePhase;
    waitsnp: array [Cache] of boolean;
  end;

var
  line: array [Cache] of array [Line] of CacheLine;
  mshr: array [Cache] of array [Line] of Mshr;
  wbuf: array [Cache] of array [Line] of array [WbIndex] of WbEntry;
  wbcount: array [Cache] of array [Line] of WbCount;
  tx: array [Cache] of TxState;
  sig: array [Cache] of array [Line] of boolean;
  doomed: array [Cache] of boolean;
  -- Lines read by the live transaction. Commit checks use this copy instead
  -- of the R bits and signature, so that a lost R bit or signature entry is
  -- caught.
  readset: array [Cache] of array [Line] of boolean;

  reqch: array [Cache] of array [Line] of ReadOp;
  snpch: array [Cache] of array [Line] of SnpOp;
  grantch: array [Cache] of array [Line] of boolean;
  datch: array [Cache] of array [Line] of Refill;

  home: array [Line] of HomeLine;

-- Helpers

function valid(s: LineState): boolean;
begin
  return s != LI;
end;

function sig_hit(c: Cache; l: Line; false_hit: boolean): boolean;
begin
  -- A false hit needs bits set by some other member.
  return tx[c] = ACTIVE & (sig[c][l] | (false_hit & exists o: Line do o != l & sig[c][o] end));
end;

function mshr_free(c: Cache): boolean;
begin
  return forall l: Line do mshr[c][l].state = MS_FREE end;
end;

function wb_room(c: Cache): boolean;
var total: 0..LINES * WB_SLOTS;
begin
  total := 0;
  for l: Line do
    total := total + wbcount[c][l];
  end;
  return total < WB_SLOTS & (!ONE_REQUEST | mshr_free(c));
end;

function can_request(c: Cache): boolean;
begin
  return mshr_free(c) & (!ONE_REQUEST | forall l: Line do wbcount[c][l] = 0 end);
end;

function tx_parked(c: Cache): boolean;
begin
  return exists l: Line do
    mshr[c][l].state != MS_FREE & mshr[c][l].acc != ACC_NONE & mshr[c][l].tx
  end;
end;

procedure clear_mshr(c: Cache; l: Line);
begin
  mshr[c][l].state := MS_FREE;
  undefine mshr[c][l].op;
  undefine mshr[c][l].acc;
  undefine mshr[c][l].tx;
  undefine mshr[c][l].lost;
end;

procedure invalidate(c: Cache; l: Line);
begin
  line[c][l].state := LI;
  undefine line[c][l].data;
  line[c][l].rbit := false;
  line[c][l].wbit := false;
end;

procedure pop_wb(c: Cache; l: Line; n: WbIndex);
begin
  for i: WbIndex do
    if i >= n & i + 1 < wbcount[c][l] then
      wbuf[c][l][i] := wbuf[c][l][i + 1];
    end;
  end;
  wbcount[c][l] := wbcount[c][l] - 1;
  undefine wbuf[c][l][wbcount[c][l]];
end;

procedure home_write_back(c: Cache; l: Line);
var
  n: WbIndex;
begin
  n := 0;
  if wbuf[c][l][n].kind = WB_EVICT then
    home[l].dir[c] := DIR_NONE;
  elsif home[l].dir[c] = DIR_OWNER then
    home[l].mem := wbuf[c][l][n].data;
    if wbuf[c][l][n].kind = WB_RELEASE then
      home[l].dir[c] := DIR_NONE;
    end;
  end;
  pop_wb(c, l, n);
end;

procedure push_wb(c: Cache; l: Line; kind: WbKind; data: Val);
var n: WbIndex;
begin
  assert wbcount[c][l] < WB_SLOTS "write-back buffer overflow";
  n := wbcount[c][l];
  wbuf[c][l][n].kind := kind;
  if kind = WB_EVICT then
    undefine wbuf[c][l][n].data;
  else
    wbuf[c][l][n].data := data;
  end;
  wbcount[c][l] := wbcount[c][l] + 1;

  -- hand the entry to an idle home at once
  if SHORT_STEPS & !home[l].busy & wbcount[c][l] = 1 then
    home_write_back(c, l);
  end;
end;

procedure age(var d: Val);
begin
  if !isundefined(d) then
    if d = D_CUR then
      d := D_OLD;
    end;
  end;
end;

-- Home node

procedure send_snoop(l: Line; c: Cache; op: SnpOp);
begin
  assert snpch[c][l] = SNP_NONE "second snoop outstanding for one line";
  snpch[c][l] := op;
  home[l].waitsnp[c] := true;
end;

procedure home_idle(l: Line);
begin
  home[l].busy := false;
  undefine home[l].requester;
  undefine home[l].op;
  undefine home[l].phase;
  for o: Cache do
    home[l].waitsnp[o] := false;
  end;
end;

procedure home_comp_ack(c: Cache; l: Line);
begin
  assert home[l].busy & home[l].phase = PH_ACK & home[l].requester = c
    "unexpected CompAck";
  home_idle(l);
end;

procedure publish(c: Cache; l: Line);
begin
  -- every other copy of the line becomes old, and every other transaction
  -- that read it can no longer commit
  for o: Cache do
    if o != c & tx[o] = ACTIVE & readset[o][l] then
      doomed[o] := true;
    end;
    age(line[o][l].data);
    for n: WbIndex do
      if n < wbcount[o][l] then
        age(wbuf[o][l][n].data);
      end;
    end;
    age(datch[o][l].data);
  end;
  age(home[l].mem);
  line[c][l].data := D_CUR;
end;

procedure clear_tx(c: Cache);
begin
  for l: Line do
    line[c][l].rbit := false;
    line[c][l].wbit := false;
    sig[c][l] := false;
    readset[c][l] := false;
  end;
  doomed[c] := false;
  tx[c] := BACK_TO_BACK ? ACTIVE : IDLE;
end;

procedure retag_clean_copies(c: Cache; kind: WbKind);
begin
  for l: Line do
    for n: WbIndex do
      if n < wbcount[c][l] then
        if wbuf[c][l][n].kind = WB_CLEAN then
          wbuf[c][l][n].kind := kind;
        end;
      end;
    end;
  end;
end;

procedure abort_tx(c: Cache);
begin
  -- the clean copies hold the current data again
  retag_clean_copies(c, WB_KEEP);

  -- drop the write set and every parked transactional access
  for l: Line do
    if line[c][l].wbit then
      invalidate(c, l);
    end;
    if mshr[c][l].state != MS_FREE & mshr[c][l].acc != ACC_NONE & mshr[c][l].tx then
      mshr[c][l].acc := ACC_NONE;
      undefine mshr[c][l].tx;
    end;
  end;
  clear_tx(c);
end;

procedure commit_tx(c: Cache);
begin
  assert !doomed[c] "committed transaction read a stale value";
  retag_clean_copies(c, WB_STALE);
  for l: Line do
    if line[c][l].wbit then
      publish(c, l);
    end;
  end;
  clear_tx(c);
end;

procedure load_value(c: Cache; l: Line; transactional: boolean);
begin
  if transactional then
    line[c][l].rbit := true;
    readset[c][l] := true;
    if !line[c][l].wbit then
      assert line[c][l].data = D_CUR "transactional load returned a stale value";
    end;
  else
    assert line[c][l].data = D_CUR "plain load returned a stale value";
  end;
end;

procedure store_value(c: Cache; l: Line; transactional: boolean);
begin
  assert line[c][l].state = LE | line[c][l].state = LM "store performed on a line not held unique";
  if transactional then
    if !line[c][l].wbit & line[c][l].state = LM then
      push_wb(c, l, WB_CLEAN, line[c][l].data);
    end;
    line[c][l].wbit := true;
    line[c][l].data := D_SPEC;
  else
    publish(c, l);
  end;
  line[c][l].state := LM;
end;

-- The home never snoops a line between its refill and the CompAck, so the
-- wake-ups, the CompAck and its receipt at the home are taken as one step.
procedure wake(c: Cache; l: Line);
begin
  if mshr[c][l].acc = ACC_LOAD then
    load_value(c, l, mshr[c][l].tx);
  elsif mshr[c][l].acc = ACC_STORE then
    store_value(c, l, mshr[c][l].tx);
  end;
  clear_mshr(c, l);
  home_comp_ack(c, l);
end;


procedure receive_refill(c: Cache; l: Line);
begin
  assert mshr[c][l].state = MS_PENDING & (mshr[c][l].op != OP_UPG | mshr[c][l].lost)
    "unexpected refill data";
  assert line[c][l].state = LI "refill over a valid line";
  if datch[c][l].unique then
    line[c][l].state := LE;
  else
    line[c][l].state := LS;
  end;
  line[c][l].data := datch[c][l].data;
  line[c][l].rbit := sig_hit(c, l, false);
  line[c][l].wbit := false;
  datch[c][l].valid := false;
  undefine datch[c][l].unique;
  undefine datch[c][l].data;
  wake(c, l);
end;

procedure receive_grant(c: Cache; l: Line);
begin
  grantch[c][l] := false;
  assert mshr[c][l].state = MS_PENDING & mshr[c][l].op = OP_UPG & !mshr[c][l].lost
    "unexpected UpgradeGrant";
  assert line[c][l].state = LS "UpgradeGrant without a shared copy";
  line[c][l].state := LE;
  wake(c, l);
end;

procedure home_grant(l: Line);
var
  c: Cache;
  alone: boolean;
begin
  c := home[l].requester;
  alone := forall o: Cache do o = c | home[l].dir[o] = DIR_NONE end;
  if home[l].op = OP_UPG then
    assert !grantch[c][l] "second UpgradeGrant";
    grantch[c][l] := true;
    home[l].dir[c] := DIR_OWNER;
  else
    assert !datch[c][l].valid "second refill";
    datch[c][l].valid := true;
    datch[c][l].data := home[l].mem;
    datch[c][l].unique := home[l].op = OP_RU | alone;
    if datch[c][l].unique then
      home[l].dir[c] := DIR_OWNER;
    else
      home[l].dir[c] := DIR_SHARER;
    end;
  end;
  home[l].phase := PH_ACK;

  -- deliver the answer in the step that sends it
  if SHORT_STEPS then
    if home[l].op = OP_UPG then
      receive_grant(c, l);
    else
      receive_refill(c, l);
    end;
  end;
end;

-- The home takes a SnpResp in the step that sends it. Nothing else moves at
-- the home for that line until every response is in, so a response in flight
-- adds states but no behavior.
procedure home_snoop_response(l: Line; c: Cache; shared: boolean; hasdata: boolean; data: Val);
begin
  assert home[l].busy & home[l].phase = PH_SNOOP & home[l].waitsnp[c]
    "unexpected snoop response";
  if hasdata then
    home[l].mem := data;
  end;
  if shared then
    home[l].dir[c] := DIR_SHARER;
  else
    home[l].dir[c] := DIR_NONE;
  end;
  home[l].waitsnp[c] := false;
  if forall o: Cache do !home[l].waitsnp[o] end then
    home_grant(l);
  end;
end;

-- A request that finds the home idle for its line is started at once, in
-- the step that sends it. Other requests and write-backs can still go first,
-- because they can be issued before it.
procedure home_start(c: Cache; l: Line);
var
  op: ReadOp;
begin
  op := reqch[c][l];
  reqch[c][l] := OP_NONE;
  assert !(op = OP_UPG & home[l].dir[c] = DIR_OWNER) "Upgrade from the owner";
  if op = OP_UPG & home[l].dir[c] = DIR_NONE then
    op := OP_RU;
  end;
  home[l].busy := true;
  home[l].requester := c;
  home[l].op := op;
  home[l].phase := PH_SNOOP;
  for o: Cache do
    home[l].waitsnp[o] := false;
  end;

  -- snoop other holders, never the requester
  for o: Cache do
    if o != c then
      if op = OP_RS & home[l].dir[o] = DIR_OWNER then
        send_snoop(l, o, SNP_SHARED);
      elsif op != OP_RS & home[l].dir[o] != DIR_NONE then
        send_snoop(l, o, SNP_INV);
      end;
    end;
  end;
  if forall o: Cache do !home[l].waitsnp[o] end then
    home_grant(l);
  end;
end;

procedure send_read(c: Cache; l: Line);
begin
  mshr[c][l].state := MS_PENDING;
  assert reqch[c][l] = OP_NONE "second read request for one line";
  reqch[c][l] := mshr[c][l].op;
  if !home[l].busy then
    home_start(c, l);
  end;
end;

procedure start_read(c: Cache; l: Line; op: ReadOp; acc: Access);
begin
  mshr[c][l].op := op;
  mshr[c][l].acc := acc;
  mshr[c][l].tx := tx[c] = ACTIVE;
  mshr[c][l].lost := false;
  if wbcount[c][l] > 0 then
    mshr[c][l].state := MS_WAIT_WB;
  else
    send_read(c, l);
  end;
end;

startstate
begin
  for c: Cache do
    for l: Line do
      invalidate(c, l);
      clear_mshr(c, l);
      undefine wbuf[c][l];
      wbcount[c][l] := 0;
      sig[c][l] := false;
      readset[c][l] := false;
      reqch[c][l] := OP_NONE;
      snpch[c][l] := SNP_NONE;
      grantch[c][l] := false;
      datch[c][l].valid := false;
      undefine datch[c][l].unique;
      undefine datch[c][l].data;
    end;
    tx[c] := BACK_TO_BACK ? ACTIVE : IDLE;
    doomed[c] := false;
  end;
  for l: Line do
    home[l].mem := D_CUR;
    for o: Cache do
      home[l].dir[o] := DIR_NONE;
    end;
    home_idle(l);
  end;
end;

-- Core, every access inside a transaction

ruleset c: Cache do
  rule "tbegin"
    tx[c] = IDLE
  ==>
  begin
    tx[c] := ACTIVE;
  end;

  rule "tcommit"
    tx[c] = ACTIVE & !tx_parked(c)
  ==>
  begin
    commit_tx(c);
  end;

  rule "tabort"
    EXPLICIT_ABORTS & tx[c] = ACTIVE
  ==>
  begin
    abort_tx(c);
  end;
end;

ruleset c: Cache; l: Line do
  rule "load hit"
    tx[c] = ACTIVE & mshr[c][l].state = MS_FREE & valid(line[c][l].state)
  ==>
  begin
    load_value(c, l, tx[c] = ACTIVE);
  end;

  rule "load miss"
    tx[c] = ACTIVE & can_request(c) & line[c][l].state = LI
  ==>
  begin
    start_read(c, l, OP_RS, ACC_LOAD);
  end;
end;

ruleset c: Cache; l: Line do
  rule "store hit"
    tx[c] = ACTIVE & mshr[c][l].state = MS_FREE
    & (line[c][l].state = LE | line[c][l].state = LM)
    & (line[c][l].wbit | line[c][l].state = LE | wb_room(c))
  ==>
  begin
    store_value(c, l, tx[c] = ACTIVE);
  end;

  rule "store upgrade"
    tx[c] = ACTIVE & can_request(c) & line[c][l].state = LS
  ==>
  begin
    start_read(c, l, OP_UPG, ACC_STORE);
  end;

  rule "store miss"
    tx[c] = ACTIVE & can_request(c) & line[c][l].state = LI
  ==>
  begin
    start_read(c, l, OP_RU, ACC_STORE);
  end;
end;

-- Cache controller

ruleset c: Cache; l: Line do
  rule "evict"
    valid(line[c][l].state) & !line[c][l].wbit
    & (READ_SET_EVICTIONS | !line[c][l].rbit)
    & mshr[c][l].state = MS_FREE & wb_room(c)
  ==>
  begin
    if line[c][l].rbit then
      sig[c][l] := true;
      if line[c][l].state = LM then
        push_wb(c, l, WB_KEEP, line[c][l].data);
      end;
    elsif line[c][l].state = LM then
      push_wb(c, l, WB_RELEASE, line[c][l].data);
    else
      push_wb(c, l, WB_EVICT, D_CUR);
    end;
    invalidate(c, l);
  end;

  rule "send read after write-back"
    mshr[c][l].state = MS_WAIT_WB & wbcount[c][l] = 0
  ==>
  begin
    send_read(c, l);
  end;

  rule "receive upgrade grant"
    grantch[c][l]
  ==>
  begin
    receive_grant(c, l);
  end;

  rule "receive refill"
    datch[c][l].valid
  ==>
  begin
    receive_refill(c, l);
  end;
end;

-- Snoops, answered as if a conflicting transaction had never touched the line

ruleset c: Cache; l: Line; false_hit: boolean do
  rule "receive snoop"
    snpch[c][l] != SNP_NONE
  ==>
  var
    op: SnpOp;
    hit: boolean;
    youngest: WbIndex;
    shared: boolean;
    hasdata: boolean;
    data: Val;
  begin
    op := snpch[c][l];
    snpch[c][l] := SNP_NONE;

    -- detect conflicts
    hit := sig_hit(c, l, false_hit);
    if tx[c] = ACTIVE then
      if line[c][l].wbit | (op = SNP_INV & (line[c][l].rbit | hit)) then
        abort_tx(c);
        hit := false;
      end;
    end;

    hasdata := false;
    undefine data;

    if valid(line[c][l].state) then
      assert !line[c][l].wbit "write-set data leaves the cache";
      if line[c][l].state = LM then
        hasdata := true;
        data := line[c][l].data;
      end;
      if op = SNP_SHARED then
        line[c][l].state := LS;
        shared := true;
      else
        invalidate(c, l);
        shared := false;
        -- an Upgrade that loses its copy, sent or not, expects data
        if mshr[c][l].state != MS_FREE then
          if mshr[c][l].op = OP_UPG then
            mshr[c][l].lost := true;
          end;
        end;
      end;
    else
      if wbcount[c][l] > 0 then
        youngest := wbcount[c][l] - 1;
        if wbuf[c][l][youngest].kind != WB_EVICT & wbuf[c][l][youngest].kind != WB_STALE then
          hasdata := true;
          data := wbuf[c][l][youngest].data;
        end;
      end;
      shared := op = SNP_SHARED & hit;
    end;
    home_snoop_response(l, c, shared, hasdata, data);
  end;
end;

-- Home rules

ruleset c: Cache; l: Line do
  rule "home starts read"
    reqch[c][l] != OP_NONE & !home[l].busy
  ==>
  begin
    home_start(c, l);
  end;

  -- The acknowledgment is taken as received at once. While it is in flight
  -- the home records the cache as no holder or as the owner with current
  -- data, so a snoop that finds the entry then gets current data.
  rule "home handles write-back"
    !home[l].busy & wbcount[c][l] > 0
  ==>
  begin
    home_write_back(c, l);
  end;
end;

-- Properties

invariant "single writer or multiple readers"
  forall l: Line do forall c: Cache do forall d: Cache do
    c != d & (line[c][l].state = LE | line[c][l].state = LM) -> line[d][l].state = LI
  end end end;

invariant "valid lines outside a write set hold the committed value"
  forall l: Line do forall c: Cache do
    valid(line[c][l].state) & !line[c][l].wbit -> line[c][l].data = D_CUR
  end end;

invariant "write set only in modified lines of a live transaction"
  forall l: Line do forall c: Cache do
    (line[c][l].wbit -> line[c][l].state = LM & tx[c] = ACTIVE)
    & (line[c][l].rbit -> valid(line[c][l].state) & tx[c] = ACTIVE)
  end end;

invariant "memory is current when no cache holds the line dirty"
  forall l: Line do
    (forall c: Cache do
       line[c][l].state != LM | line[c][l].wbit
     end
     & forall c: Cache do wbcount[c][l] = 0 end
     & !home[l].busy)
    -> home[l].mem = D_CUR
  end;

liveness "every state can drain"
  forall c: Cache do forall l: Line do
    mshr[c][l].state = MS_FREE & wbcount[c][l] = 0
    & reqch[c][l] = OP_NONE & snpch[c][l] = SNP_NONE
    & !grantch[c][l] & !datch[c][l].valid
  end end;
