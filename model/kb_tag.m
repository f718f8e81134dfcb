-- slot 0 holds codeword X (row codeword of set s, bit b in its right half)
-- and slot 1 holds codeword Y (set s + 1, bit b in its left half). A slot is
-- also the lane and the syndrome bank of its codeword. A syndrome is kept as
-- two parity bits, b and one private bit of the codeword. Flip-plane toggles
-- and credit returns take effect in the step that causes them, because the
-- protocol never reads them. A tick is a cycle boundary of the flip budget,
-- and a second carrier is seen only through its claim on that budget.

const
  SD_CREDITS : 2;
  QUEUE_MAX : 3;
  REPORT_MAX : 4;

  -- flip budget scaled to two carriers and results of up to two flips
  FLIP_SHARE : 1;
  FLIP_BANK : 2;
  FLIP_MAX : 2;
  FLIP_HOLD_MAX : 2;

type
  slot_t : 0..1;
  gen_t : 0..3;
  phase_t : enum { FORMING, ACTIVE, LEFT };
  syn_t : record
    b : boolean;
    p : boolean;
  end;
  credit_t : 0..SD_CREDITS;
  qcount_t : 0..QUEUE_MAX;
  qidx_t : 0..QUEUE_MAX - 1;
  delta_t : record
    gen : gen_t;
    d : syn_t;
    supd : boolean;
  end;
  dqueue_t : record
    n : qcount_t;
    e : array [qidx_t] of delta_t;
  end;
  report_t : record
    n : 0..REPORT_MAX;
    nonzero : array [0..REPORT_MAX - 1] of boolean;
  end;
  read_t : record
    valid : boolean;
    gen : gen_t;
    s : syn_t;
    limit : boolean;
  end;
  queued_t : record
    slot : slot_t;
    gen : gen_t;
    s : syn_t;
  end;
  release_t : record
    valid : boolean;
    set_dirty : boolean;
  end;

var
  -- data bits
  skip_off : boolean;
  rx_b : boolean;
  err_b : boolean;
  fp_b : boolean;
  b_retired : boolean;
  rx_p : array [slot_t] of boolean;
  err_p : array [slot_t] of boolean;
  fp_p : array [slot_t] of boolean;

  -- window
  phase : array [slot_t] of phase_t;
  has_b : array [slot_t] of boolean;
  win_gen : array [slot_t] of gen_t;
  syn_sent : array [slot_t] of boolean;
  syn_written : array [slot_t] of boolean;

  -- kb_wmem syndrome store
  ent_syn : array [slot_t] of syn_t;
  ent_gen : array [slot_t] of gen_t;
  bank_queue : array [slot_t] of dqueue_t;
  reports : array [slot_t] of report_t;

  -- kb_sched
  dirty : array [slot_t] of boolean;
  inflight : array [slot_t] of boolean;

  -- engines
  rd : array [slot_t] of read_t;

  -- kb_supd
  rq_n : 0..2;
  rq : array [0..1] of queued_t;
  change : array [slot_t] of boolean;
  wq : array [slot_t] of dqueue_t;
  credit : array [slot_t] of credit_t;
  rel : array [slot_t] of release_t;
  flip_credit : 0..FLIP_BANK;
  flip_held : 0..FLIP_HOLD_MAX;

  -- observers
  written : array [slot_t] of boolean;
  rej_ok : array [slot_t] of boolean;

-- helpers

function sxor(x : syn_t; y : syn_t) : syn_t;
var z : syn_t;
begin
  z.b := x.b != y.b;
  z.p := x.p != y.p;
  return z;
end;

function zero() : syn_t;
var z : syn_t;
begin
  z.b := false;
  z.p := false;
  return z;
end;

function nonzero(x : syn_t) : boolean;
begin
  return x.b | x.p;
end;

-- an entry of an old generation reads as zero
function stored(sl : slot_t) : syn_t;
begin
  if ent_gen[sl] = win_gen[sl] then
    return ent_syn[sl];
  end;
  return zero();
end;

-- issue read: the entry plus every queued delta that will be written
function issue_read(sl : slot_t) : syn_t;
var v : syn_t;
begin
  v := stored(sl);
  for i : qidx_t do
    if i < bank_queue[sl].n then
      if bank_queue[sl].e[i].gen = win_gen[sl] then
        v := sxor(v, bank_queue[sl].e[i].d);
      end;
    end;
  end;
  return v;
end;

-- parity of the current errors of the codeword in the slot
function expected(sl : slot_t) : syn_t;
var z : syn_t;
begin
  z.b := has_b[sl] & (err_b != (rx_b & !syn_written[sl]));
  z.p := syn_written[sl] & err_p[sl];
  return z;
end;

procedure push(var q : dqueue_t; g : gen_t; d : syn_t; supd : boolean);
begin
  assert q.n < QUEUE_MAX "delta queue overflow";
  q.e[q.n].gen := g;
  q.e[q.n].d := d;
  q.e[q.n].supd := supd;
  q.n := q.n + 1;
end;

procedure pop(var q : dqueue_t);
begin
  for i : qidx_t do
    if i + 1 < q.n then
      q.e[i] := q.e[i + 1];
    end;
  end;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

function flips(x : syn_t) : 0..FLIP_MAX;
begin
  return (x.b ? 1 : 0) + (x.p ? 1 : 0);
end;

-- the head result holds a credit for each write it can cause
function head_credited() : boolean;
begin
  return credit[rq[0].slot] >= 1 &
         (!rq[0].s.b | !has_b[1 - rq[0].slot] | credit[1 - rq[0].slot] >= 1);
end;

function decodes(sl : slot_t) : 0..4;
var n : 0..4;
begin
  n := 0;
  if rd[sl].valid then n := n + 1; end;
  if rel[sl].valid then n := n + 1; end;
  for i : 0..1 do
    if i < rq_n then
      if rq[i].slot = sl then n := n + 1; end;
    end;
  end;
  return n;
end;

function entry_matches(sl : slot_t) : boolean;
var v : syn_t;
    x : syn_t;
begin
  v := stored(sl);
  x := expected(sl);
  return v.b = x.b & v.p = x.p;
end;

function entry_nonzero(sl : slot_t) : boolean;
var v : syn_t;
begin
  v := stored(sl);
  return nonzero(v);
end;

function quiet() : boolean;
begin
  if rq_n != 0 then return false; end;
  for sl : slot_t do
    if rd[sl].valid | rel[sl].valid | bank_queue[sl].n != 0 |
       wq[sl].n != 0 | reports[sl].n != 0  then
      return false;
    end;
  end;
  return true;
end;

function ready(sl : slot_t) : boolean;
begin
  return phase[sl] = ACTIVE & !inflight[sl] & (dirty[sl] | skip_off);
end;

-- start: X active with its syndrome written, Y forming with a stale entry

ruleset skip : boolean; eb : boolean; ex : boolean; ey : boolean do
startstate "start"
begin
  skip_off := skip;
  rx_b := eb;
  err_b := eb;
  fp_b := false;
  b_retired := false;
  rx_p[0] := ex;
  err_p[0] := ex;
  rx_p[1] := ey;
  err_p[1] := ey;
  for sl : slot_t do
    fp_p[sl] := false;
    has_b[sl] := true;
    win_gen[sl] := 1;
    bank_queue[sl].n := 0;
    undefine bank_queue[sl].e;
    wq[sl].n := 0;
    undefine wq[sl].e;
    reports[sl].n := 0;
    undefine reports[sl].nonzero;
    inflight[sl] := false;
    rd[sl].valid := false;
    undefine rd[sl].gen;
    undefine rd[sl].s;
    undefine rd[sl].limit;
    change[sl] := false;
    credit[sl] := SD_CREDITS;
    rel[sl].valid := false;
    undefine rel[sl].set_dirty;
    written[sl] := false;
    rej_ok[sl] := false;
  end;
  rq_n := 0;
  undefine rq;
  flip_credit := 0;
  flip_held := 0;

  phase[0] := ACTIVE;
  syn_sent[0] := true;
  syn_written[0] := true;
  ent_gen[0] := 1;
  ent_syn[0].b := eb;
  ent_syn[0].p := ex;
  dirty[0] := eb | ex;

  phase[1] := FORMING;
  syn_sent[1] := false;
  syn_written[1] := false;
  ent_gen[1] := 0;
  ent_syn[1].b := true;
  ent_syn[1].p := true;
  dirty[1] := false;
end;
endruleset;

-- kb_syn

ruleset sl : slot_t do
rule "kb_syn delta"
  phase[sl] = FORMING & !syn_sent[sl]
==>
var d : syn_t;
begin
  d.b := has_b[sl] & rx_b;
  d.p := rx_p[sl];
  push(bank_queue[sl], win_gen[sl], d, false);
  change[sl] := true;
  syn_sent[sl] := true;
end;
endruleset;

-- kb_sched issue: read, dirty clear, in flight, change-bit clear in one cycle

ruleset sl : slot_t do
rule "issue"
  ready(sl)
==>
begin
  assert !rd[sl].valid "issue while a decode is in flight";
  dirty[sl] := false;
  inflight[sl] := true;
  if wq[sl].n = 0 then
    change[sl] := false;
  end;
  rd[sl].valid := true;
  rd[sl].gen := win_gen[sl];
  rd[sl].s := issue_read(sl);
  rd[sl].limit := b_retired;
  written[sl] := false;
  rej_ok[sl] := false;
end;
endruleset;

-- engine and kb_supd intake: clean and rejected results release at once,
-- corrected ones join the carrier queue; a reject models errors outside the
-- modelled bits

ruleset sl : slot_t; reject : boolean do
rule "result"
  rd[sl].valid & (!reject | nonzero(rd[sl].s))
==>
begin
  assert inflight[sl] "result of a codeword not in flight";
  if nonzero(rd[sl].s) & !reject & !(rd[sl].s.b & rd[sl].limit) then
    rq[rq_n].slot := sl;
    rq[rq_n].gen := rd[sl].gen;
    rq[rq_n].s := rd[sl].s;
    rq_n := rq_n + 1;
  else
    assert !rel[sl].valid "second release";
    rel[sl].valid := true;
    rel[sl].set_dirty := skip_off;
    if nonzero(rd[sl].s) & !written[sl] then
      rej_ok[sl] := true;
    end;
  end;
  rd[sl].valid := false;
  undefine rd[sl].gen;
  undefine rd[sl].s;
  undefine rd[sl].limit;
end;
endruleset;

-- kb_supd validation in queue order; the results validated between two
-- ticks are those of one cycle

rule "validate"
  rq_n > 0 & head_credited() & flips(rq[0].s) <= flip_credit
==>
var h : slot_t;
    o : slot_t;
    r : queued_t;
    pass : boolean;
    cross : syn_t;
begin
  r := rq[0];
  h := r.slot;
  o := 1 - h;
  assert inflight[h] "validation of a codeword not in flight";
  pass := win_gen[h] = r.gen & phase[h] = ACTIVE & !(r.s.b & b_retired) &
          !change[h];
  flip_held := 0;
  if pass then
    flip_credit := flip_credit - flips(r.s);
    if r.s.b then
      assert err_b "bit b flipped without an error";
      err_b := false;
      fp_b := !fp_b;
      if has_b[o] then
        cross.b := true;
        cross.p := false;
        push(wq[o], win_gen[o], cross, true);
        credit[o] := credit[o] - 1;
        change[o] := true;
      end;
    end;
    if r.s.p then
      assert err_p[h] "private bit flipped without an error";
      err_p[h] := false;
      fp_p[h] := !fp_p[h];
    end;
    push(wq[h], r.gen, r.s, true);
    credit[h] := credit[h] - 1;
    change[h] := true;
  end;
  assert !rel[h].valid "second release";
  rel[h].valid := true;
  rel[h].set_dirty := !pass & win_gen[h] = r.gen & phase[h] = ACTIVE;
  if rq_n = 2 then
    rq[0] := rq[1];
  end;
  rq_n := rq_n - 1;
  undefine rq[rq_n];
  if rq_n = 0 then
    flip_credit := 0;
  end;
end;

-- cycle boundary of the flip budget while results wait and none can be
-- validated; the parameter is the other carrier leaving its share unused

ruleset spare : boolean do
rule "tick"
  rq_n > 0 & !(head_credited() & flips(rq[0].s) <= flip_credit)
==>
var next : 0..FLIP_BANK + 2 * FLIP_SHARE;
begin
  if head_credited() then
    assert flip_held < FLIP_HOLD_MAX "head held by the flip budget past its bound";
    flip_held := flip_held + 1;
  else
    flip_held := 0;
  end;
  next := flip_credit + FLIP_SHARE;
  if spare then
    next := next + FLIP_SHARE;
  end;
  if next > FLIP_BANK then
    next := FLIP_BANK;
  end;
  flip_credit := next;
end;
endruleset;

-- kb_supd to kb_wmem: the credit was taken at validation

ruleset sl : slot_t do
rule "delta handoff"
  wq[sl].n > 0
==>
begin
  push(bank_queue[sl], wq[sl].e[0].gen, wq[sl].e[0].d, true);
  pop(wq[sl]);
end;
endruleset;

-- kb_wmem read-modify-write of the queue head

ruleset sl : slot_t do
rule "write"
  bank_queue[sl].n > 0
==>
var d : delta_t;
    n : syn_t;
begin
  d := bank_queue[sl].e[0];
  pop(bank_queue[sl]);
  if d.supd then
    assert credit[sl] < SD_CREDITS "credit above its start";
    credit[sl] := credit[sl] + 1;
  end;
  if d.gen = win_gen[sl] then
    n := sxor(stored(sl), d.d);
    ent_syn[sl] := n;
    ent_gen[sl] := win_gen[sl];
    assert reports[sl].n < REPORT_MAX "report queue overflow";
    reports[sl].nonzero[reports[sl].n] := nonzero(n);
    reports[sl].n := reports[sl].n + 1;
    written[sl] := true;
    rej_ok[sl] := false;
    if !d.supd then
      syn_written[sl] := true;
    end;
  end;
end;
endruleset;

-- kb_sched takes write reports and releases

ruleset sl : slot_t do
rule "write report"
  reports[sl].n > 0
==>
begin
  dirty[sl] := reports[sl].nonzero[0];
  for i : 0..REPORT_MAX - 2 do
    if i + 1 < reports[sl].n then
      reports[sl].nonzero[i] := reports[sl].nonzero[i + 1];
    end;
  end;
  reports[sl].n := reports[sl].n - 1;
  undefine reports[sl].nonzero[reports[sl].n];
end;
endruleset;

ruleset sl : slot_t do
rule "release"
  rel[sl].valid
==>
begin
  assert inflight[sl] "release of a codeword not in flight";
  inflight[sl] := false;
  if rel[sl].set_dirty then
    dirty[sl] := true;
  end;
  rel[sl].valid := false;
  undefine rel[sl].set_dirty;
end;
endruleset;

-- window: Y becomes active, X leaves, b retires, X' becomes active as Y leaves

rule "Y active"
  phase[1] = FORMING & has_b[1] & syn_written[1]
==>
begin
  phase[1] := ACTIVE;
end;

ruleset ep : boolean do
rule "X leaves"
  phase[0] = ACTIVE & has_b[0] & phase[1] = ACTIVE
==>
begin
  phase[0] := FORMING;
  has_b[0] := false;
  win_gen[0] := win_gen[0] + 1;
  rx_p[0] := ep;
  err_p[0] := ep;
  fp_p[0] := false;
  syn_sent[0] := false;
  syn_written[0] := false;
  rej_ok[0] := false;
end;
endruleset;

rule "b retires"
  !has_b[0] & !b_retired
==>
begin
  b_retired := true;
end;

rule "X' active, Y leaves"
  phase[0] = FORMING & syn_written[0] & b_retired & phase[1] = ACTIVE
==>
begin
  phase[0] := ACTIVE;
  phase[1] := LEFT;
  has_b[1] := false;
  win_gen[1] := win_gen[1] + 1;
  rx_p[1] := false;
  err_p[1] := false;
  fp_p[1] := false;
  syn_written[1] := false;
  rej_ok[1] := false;
end;

rule "end"
  phase[1] = LEFT & quiet() & !ready(0) & !inflight[0] & !inflight[1]
==>
begin
end;

-- properties

invariant "at most one decode per codeword in flight"
  forall sl : slot_t do
    decodes(sl) <= 1 & (inflight[sl] = (decodes(sl) = 1))
  end;

invariant "no delta lost"
  quiet() ->
    forall sl : slot_t do entry_matches(sl) end;

invariant "flip plane matches the corrections"
  quiet() ->
    (fp_b = (rx_b != err_b) &
     forall sl : slot_t do fp_p[sl] = (rx_p[sl] != err_p[sl]) end);

invariant "nonzero active codeword is dirty, in flight or rejected unchanged"
  quiet() ->
    forall sl : slot_t do
      (phase[sl] = ACTIVE & !inflight[sl] & entry_nonzero(sl)) ->
        (dirty[sl] | rej_ok[sl])
    end;

liveness "every run can drain to the end of the window"
  quiet() & phase[1] = LEFT & !inflight[0];

invariant "credits return"
  quiet() -> forall sl : slot_t do credit[sl] = SD_CREDITS end;

-- scenarios that must be reachable

cover "both codewords through b queued to correct it"
  rq_n = 2 & rq[0].s.b & rq[1].s.b;

cover "crossing delta of an old generation queued"
  exists i : qidx_t do
    i < bank_queue[0].n & bank_queue[0].e[i].supd &
    bank_queue[0].e[i].gen != win_gen[0]
  end;

cover "discarded result sets dirty"
  exists sl : slot_t do rel[sl].valid & rel[sl].set_dirty & !skip_off end;

cover "crossing delta into the forming set"
  exists i : qidx_t do
    i < wq[1].n & phase[1] = FORMING
  end;

cover "late result of a left set"
  exists i : 0..1 do
    i < rq_n & rq[i].slot = 0 & rq[i].gen != win_gen[0]
  end;
