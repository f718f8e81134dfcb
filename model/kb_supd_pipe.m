-- one transition is one clock cycle. Slot 0 holds codeword X (set s, bit b
-- in its right half) and slot 1 holds codeword Y (set s + 1, bit b in its
-- left half). A slot is also the lane, the engine and the syndrome bank of
-- its codeword, and each bank holds the one entry of its slot. A syndrome is
-- two parity bits, b and a private bit. A second carrier is seen only through
-- its claim on the flip budget.

const
  SD_CREDITS : 2;
  FT_CREDITS : 2;
  DECODE_LAT : 3;
  VALIDATE_MAX : 2;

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
  qidx_t : 0..SD_CREDITS - 1;
  dstage_t : 0..DECODE_LAT - 1;
  flip_t : 0..FLIP_BANK;

  -- kb_supd delta waiting in a bank queue
  entry_t : record
    gen : gen_t;
    d : syn_t;
  end;

  -- delta selected in the previous cycle, with the word read for it
  modify_t : record
    valid : boolean;
    gen : gen_t;
    d : syn_t;
    last : boolean;
    rgen : gen_t;
    rsyn : syn_t;
  end;

  -- entry written in the previous cycle
  write_t : record
    valid : boolean;
    gen : gen_t;
    syn : syn_t;
  end;

  bank_t : record
    ram_gen : gen_t;
    ram_syn : syn_t;
    n : 0..SD_CREDITS;
    q : array [qidx_t] of entry_t;
    m : modify_t;
    p : write_t;
    report : boolean;
    report_nonzero : boolean;
    credit_back : boolean;
  end;

  decode_t : record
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

  delta_t : record
    valid : boolean;
    gen : gen_t;
    d : syn_t;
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

  -- window
  phase : array [slot_t] of phase_t;
  has_b : array [slot_t] of boolean;
  win_gen : array [slot_t] of gen_t;
  syn_sent : array [slot_t] of boolean;
  syn_written : array [slot_t] of boolean;

  -- window facts registered at the kb_supd ports, as they stood in the
  -- previous cycle: slot active and not leaving, slot still holding its
  -- codeword through b and not leaving, generation, b retired
  judge_open : array [slot_t] of boolean;
  judge_cross : array [slot_t] of boolean;
  judge_gen : array [slot_t] of gen_t;
  judge_retired : boolean;

  -- kb_wmem syndrome banks and the flip bank of b
  bank : array [slot_t] of bank_t;
  ft_queue : 0..FT_CREDITS;
  ft_credit_back : boolean;

  -- kb_sched
  dirty : array [slot_t] of boolean;
  inflight : array [slot_t] of boolean;

  -- decision register, issue read and engine stages per lane
  iss : array [slot_t] of boolean;
  iss_gen : array [slot_t] of gen_t;
  dec : array [slot_t] of array [dstage_t] of decode_t;

  -- kb_supd: result queue, change bits, write queues per bank, credits
  rq_n : 0..2;
  rq : array [0..1] of queued_t;
  change : array [slot_t] of boolean;
  wq_n : array [slot_t] of 0..SD_CREDITS;
  wq : array [slot_t] of array [qidx_t] of entry_t;
  fq_n : 0..FT_CREDITS;
  sd_credit : array [slot_t] of 0..SD_CREDITS;
  ft_credit : 0..FT_CREDITS;

  -- flip budget of the carrier and cycles its head has waited on it
  flip_credit : flip_t;
  flip_held : 0..FLIP_HOLD_MAX;

  -- observers
  shadow : array [slot_t] of syn_t;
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

function same(x : syn_t; y : syn_t) : boolean;
begin
  return x.b = y.b & x.p = y.p;
end;

-- a word of an old generation reads as zero
function as_read(g : gen_t; x : syn_t; cur : gen_t) : syn_t;
begin
  if g = cur then
    return x;
  end;
  return zero();
end;

function stored(sl : slot_t) : syn_t;
begin
  return as_read(bank[sl].ram_gen, bank[sl].ram_syn, win_gen[sl]);
end;

function stored_nonzero(sl : slot_t) : boolean;
var v : syn_t;
begin
  v := stored(sl);
  return nonzero(v);
end;

-- issue read: the stored word and every delta it cannot hold yet, including
-- the kb_supd and kb_syn deltas of the cycle
function issue_read(k : bank_t; g : gen_t; extra : syn_t) : syn_t;
var v : syn_t;
begin
  v := sxor(as_read(k.ram_gen, k.ram_syn, g), extra);
  if k.m.valid then
    if k.m.gen = g then
      v := sxor(v, k.m.d);
    end;
  end;
  for i : qidx_t do
    if i < k.n then
      if k.q[i].gen = g then
        v := sxor(v, k.q[i].d);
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

function entry_matches(sl : slot_t) : boolean;
var v : syn_t;
    x : syn_t;
begin
  v := stored(sl);
  x := expected(sl);
  return same(v, x);
end;

function shadow_matches(sl : slot_t) : boolean;
var v : syn_t;
begin
  v := stored(sl);
  return same(v, shadow[sl]);
end;

function bank_idle(sl : slot_t) : boolean;
begin
  return bank[sl].n = 0 & !bank[sl].m.valid;
end;

function flips(s : syn_t) : 0..FLIP_MAX;
begin
  return (s.b ? 1 : 0) + (s.p ? 1 : 0);
end;

function decoding(sl : slot_t) : boolean;
begin
  return iss[sl] | exists i : dstage_t do dec[sl][i].valid end;
end;

function quiet() : boolean;
begin
  if rq_n != 0 | fq_n != 0 | ft_queue != 0 | ft_credit_back then
    return false;
  end;
  for sl : slot_t do
    if decoding(sl) | !bank_idle(sl) | wq_n[sl] != 0 | bank[sl].report |
       bank[sl].credit_back then
      return false;
    end;
  end;
  return true;
end;

function ready(sl : slot_t) : boolean;
begin
  return phase[sl] = ACTIVE & !inflight[sl] & (dirty[sl] | skip_off);
end;


function decodes(sl : slot_t) : 0..4;
var n : 0..4;
begin
  n := 0;
  if iss[sl] then n := n + 1; end;
  for i : dstage_t do
    if dec[sl][i].valid then n := n + 1; end;
  end;
  for i : 0..1 do
    if i < rq_n then
      if rq[i].slot = sl then n := n + 1; end;
    end;
  end;
  return n;
end;

procedure clear_decode(var x : decode_t);
begin
  x.valid := false;
  undefine x.gen;
  undefine x.s;
  undefine x.limit;
end;

procedure clear_write(var x : write_t);
begin
  x.valid := false;
  undefine x.gen;
  undefine x.syn;
end;

procedure clear_modify(var x : modify_t);
begin
  x.valid := false;
  undefine x.gen;
  undefine x.d;
  undefine x.last;
  undefine x.rgen;
  undefine x.rsyn;
end;

procedure clear_delta(var x : delta_t);
begin
  x.valid := false;
  undefine x.gen;
  undefine x.d;
end;

procedure push_write(sl : slot_t; g : gen_t; d : syn_t);
begin
  assert wq_n[sl] < SD_CREDITS "write queue overflow";
  wq[sl][wq_n[sl]].gen := g;
  wq[sl][wq_n[sl]].d := d;
  wq_n[sl] := wq_n[sl] + 1;
end;

procedure pop_write(sl : slot_t);
begin
  for i : qidx_t do
    if i + 1 < wq_n[sl] then
      wq[sl][i] := wq[sl][i + 1];
    end;
  end;
  wq_n[sl] := wq_n[sl] - 1;
  undefine wq[sl][wq_n[sl]];
end;

procedure enqueue(var k : bank_t; g : gen_t; d : syn_t);
begin
  assert k.n < SD_CREDITS "bank queue overflow";
  k.q[k.n].gen := g;
  k.q[k.n].d := d;
  k.n := k.n + 1;
end;

procedure dequeue(var k : bank_t);
begin
  for i : qidx_t do
    if i + 1 < k.n then
      k.q[i] := k.q[i + 1];
    end;
  end;
  k.n := k.n - 1;
  undefine k.q[k.n];
end;

-- start: X active with its syndrome written, Y forming over a stale entry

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
    has_b[sl] := true;
    win_gen[sl] := 1;
    bank[sl].n := 0;
    undefine bank[sl].q;
    clear_modify(bank[sl].m);
    clear_write(bank[sl].p);
    bank[sl].report := false;
    undefine bank[sl].report_nonzero;
    bank[sl].credit_back := false;
    inflight[sl] := false;
    iss[sl] := false;
    undefine iss_gen[sl];
    for i : dstage_t do
      clear_decode(dec[sl][i]);
    end;
    change[sl] := false;
    wq_n[sl] := 0;
    undefine wq[sl];
    sd_credit[sl] := SD_CREDITS;
    written[sl] := false;
    rej_ok[sl] := false;
  end;
  fq_n := 0;
  ft_queue := 0;
  ft_credit_back := false;
  ft_credit := FT_CREDITS;
  flip_credit := 0;
  flip_held := 0;
  rq_n := 0;
  undefine rq;

  phase[0] := ACTIVE;
  syn_sent[0] := true;
  syn_written[0] := true;
  bank[0].ram_gen := 1;
  bank[0].ram_syn.b := eb;
  bank[0].ram_syn.p := ex;
  shadow[0] := bank[0].ram_syn;
  dirty[0] := eb | ex;

  phase[1] := FORMING;
  syn_sent[1] := false;
  syn_written[1] := false;
  bank[1].ram_gen := 0;
  bank[1].ram_syn.b := true;
  bank[1].ram_syn.p := true;
  shadow[1] := zero();
  dirty[1] := false;

  for sl : slot_t do
    judge_open[sl] := phase[sl] = ACTIVE;
    judge_cross[sl] := true;
    judge_gen[sl] := win_gen[sl];
  end;
  judge_retired := false;
end;
endruleset;


-- the parameters are the choices of the environment in this cycle: an
-- issue per lane, an engine reject per lane, a kb_syn delta into the forming
-- set, a window event (1: X leaves, 2: b retires), the flip bank busy with
-- row traffic, the private error of the codeword that replaces X, kb_supd
-- holding its write queues for a cycle, and the other carrier leaving its
-- flip share unused.

ruleset i0 : boolean; i1 : boolean; j0 : boolean; j1 : boolean;
        syn : boolean; ev : 0..2; busy : boolean; np : boolean;
        hold : boolean; spare : boolean do
rule "cycle"
  (!i0 | (ready(0) & ev != 1)) &
  (!i1 | (ready(1) & !(phase[0] = FORMING & bank[0].m.valid &
                        bank[0].m.last))) &
  (!j0 | dec[0][DECODE_LAT - 1].valid) & (!j1 | dec[1][DECODE_LAT - 1].valid) &
  (!syn | ((phase[1] = FORMING & !syn_sent[1]) |
           (phase[0] = FORMING & !syn_sent[0] & b_retired))) &
  (ev != 1 | (phase[0] = ACTIVE & has_b[0] & phase[1] = ACTIVE)) &
  (ev != 2 | (!has_b[0] & !b_retired)) &
  (ev = 1 | !np) &
  (!busy | ft_queue > 0) &
  (!hold | wq_n[0] + wq_n[1] + fq_n > 0) &
  (!spare | rq_n > 0 | dec[0][DECODE_LAT - 1].valid |
            dec[1][DECODE_LAT - 1].valid)
==>
var issue : array [slot_t] of boolean;
    reject : array [slot_t] of boolean;
    old_bank : array [slot_t] of bank_t;
    old_gen : array [slot_t] of gen_t;
    old_phase : array [slot_t] of phase_t;
    old_retired : boolean;
    old_iss : array [slot_t] of boolean;
    old_ft_back : boolean;
    leaving : array [slot_t] of boolean;
    set_dirty : array [slot_t] of boolean;
    clear_dirty : array [slot_t] of boolean;
    release : array [slot_t] of boolean;
    activate : array [slot_t] of boolean;
    syn_in : array [slot_t] of boolean;
    syn_d : syn_t;
    accepted : array [slot_t] of syn_t;
    offer : array [slot_t] of delta_t;
    ft_offer : boolean;
    in_d : delta_t;
    out : decode_t;
    change_set : array [slot_t] of boolean;
    credit_left : array [slot_t] of 0..SD_CREDITS;
    ft_left : 0..FT_CREDITS;
    flip_left : flip_t;
    flip_next : 0..FLIP_BANK + 2 * FLIP_SHARE;
    base_gen : gen_t;
    base_syn : syn_t;
    v : syn_t;
    readv : array [slot_t] of syn_t;
    cross : syn_t;
    r : queued_t;
    h : slot_t;
    o : slot_t;
    pass : boolean;
    stall : boolean;
    flip_only : boolean;
    done_n : 0..2;
    keep : array [0..1] of queued_t;
    keep_n : 0..2;
    head : entry_t;
    merged : boolean;
begin
  issue[0] := i0;
  issue[1] := i1;
  reject[0] := j0;
  reject[1] := j1;
  for sl : slot_t do
    old_bank[sl] := bank[sl];
    old_gen[sl] := win_gen[sl];
    old_phase[sl] := phase[sl];
    old_iss[sl] := iss[sl];
    leaving[sl] := false;
    set_dirty[sl] := false;
    clear_dirty[sl] := false;
    release[sl] := false;
    activate[sl] := false;
    syn_in[sl] := false;
    change_set[sl] := false;
    credit_left[sl] := sd_credit[sl];
  end;
  old_retired := b_retired;
  old_ft_back := ft_credit_back;
  ft_left := ft_credit;
  flip_left := flip_credit;
  leaving[0] := ev = 1;

  -- write queue heads offered on sd_valid and ft_valid
  for sl : slot_t do
    clear_delta(offer[sl]);
    if !hold & wq_n[sl] > 0 then
      offer[sl].valid := true;
      offer[sl].gen := wq[sl][0].gen;
      offer[sl].d := wq[sl][0].d;
      pop_write(sl);
    end;
  end;
  ft_offer := !hold & fq_n > 0;
  if ft_offer then
    fq_n := fq_n - 1;
  end;

  -- deltas reaching kb_wmem in this cycle
  syn_d := zero();
  if syn then
    if phase[1] = FORMING & !syn_sent[1] then
      syn_in[1] := true;
      syn_sent[1] := true;
      syn_d.b := has_b[1] & rx_b;
      syn_d.p := rx_p[1];
    else
      syn_in[0] := true;
      syn_sent[0] := true;
      syn_d.p := rx_p[0];
    end;
  end;
  for sl : slot_t do
    accepted[sl] := zero();
    in_d := offer[sl];
    if in_d.valid then
      if in_d.gen = old_gen[sl] then
        accepted[sl] := in_d.d;
      end;
    end;
    if syn_in[sl] then
      accepted[sl] := sxor(accepted[sl], syn_d);
      change_set[sl] := true;
    end;
    shadow[sl] := sxor(shadow[sl], accepted[sl]);
  end;

  -- decision: dirty clear and in flight; the read, the issue event to
  -- kb_supd and its change-bit clear follow in the next cycle
  for sl : slot_t do
    if issue[sl] then
      clear_dirty[sl] := true;
      inflight[sl] := true;
    end;
    if iss[sl] then
      v := issue_read(old_bank[sl], old_gen[sl], accepted[sl]);
      assert same(v, shadow[sl]) "issue read misses an accepted delta";
      readv[sl] := v;

      -- a delta still in the write queue is not in the read, so the bit stays
      if wq_n[sl] = 0 then
        change[sl] := false;
      else
        cover "change bit kept by a waiting delta" true;
      end;
      written[sl] := false;
      rej_ok[sl] := false;
    end;
  end;

  -- syndrome banks: modify and write the delta selected in the previous
  -- cycle, then select the next one and read its entry
  for sl : slot_t do
    if old_bank[sl].report then
      if old_bank[sl].report_nonzero then
        set_dirty[sl] := true;
        if issue[sl] then
          cover "dirty set by a write and cleared by an issue in one cycle" true;
        end;
      else
        clear_dirty[sl] := true;
      end;
    end;
    bank[sl].report := false;
    undefine bank[sl].report_nonzero;

    clear_write(bank[sl].p);
    if old_bank[sl].m.valid then
      if old_bank[sl].m.gen = old_gen[sl] & !leaving[sl] then
        if old_bank[sl].p.valid then
          base_gen := old_bank[sl].p.gen;
          base_syn := old_bank[sl].p.syn;
          cover "deltas to one entry in consecutive cycles"
            old_bank[sl].p.gen = old_bank[sl].m.gen;
        else
          base_gen := old_bank[sl].m.rgen;
          base_syn := old_bank[sl].m.rsyn;
        end;
        bank[sl].ram_gen := old_bank[sl].m.gen;
        bank[sl].ram_syn := sxor(as_read(base_gen, base_syn,
                                         old_bank[sl].m.gen),
                                 old_bank[sl].m.d);
        bank[sl].p.valid := true;
        bank[sl].p.gen := bank[sl].ram_gen;
        bank[sl].p.syn := bank[sl].ram_syn;
        bank[sl].report := true;
        bank[sl].report_nonzero := nonzero(bank[sl].ram_syn);
        written[sl] := true;
        rej_ok[sl] := false;
        if old_bank[sl].m.last then
          activate[sl] := true;
          syn_written[sl] := true;
        end;
      else
        cover "delta of an old generation dropped" true;
      end;
    end;

    clear_modify(bank[sl].m);
    bank[sl].credit_back := false;
    head.gen := 0;
    head.d := zero();
    merged := false;
    if old_bank[sl].n > 0 then
      head := old_bank[sl].q[0];
    end;
    if syn_in[sl] then
      bank[sl].m.valid := true;
      bank[sl].m.gen := old_gen[sl];
      bank[sl].m.d := syn_d;
      bank[sl].m.last := true;
      if old_bank[sl].n > 0 then
        if head.gen = old_gen[sl] then
          cover "kb_syn and kb_supd deltas merged in one cycle" true;
          bank[sl].m.d := sxor(syn_d, head.d);
          merged := true;
        end;
      end;
    elsif old_bank[sl].n > 0 then
      bank[sl].m.valid := true;
      bank[sl].m.gen := head.gen;
      bank[sl].m.d := head.d;
      bank[sl].m.last := false;
      merged := true;
    end;
    if merged then
      dequeue(bank[sl]);
      bank[sl].credit_back := true;
    end;
    if bank[sl].m.valid then
      bank[sl].m.rgen := old_bank[sl].ram_gen;
      bank[sl].m.rsyn := old_bank[sl].ram_syn;
    end;
    in_d := offer[sl];
    if in_d.valid then
      enqueue(bank[sl], in_d.gen, in_d.d);
    end;
  end;

  -- read and engine stages; results of this cycle join the carrier queue
  -- in lane order
  keep_n := rq_n;
  keep := rq;
  for sl : slot_t do
    out := dec[sl][DECODE_LAT - 1];
    if out.valid then
      if nonzero(out.s) & !reject[sl] & !(out.s.b & out.limit) then
        keep[keep_n].slot := sl;
        keep[keep_n].gen := out.gen;
        keep[keep_n].s := out.s;
        keep_n := keep_n + 1;
      else
        release[sl] := true;
        if skip_off then
          set_dirty[sl] := true;
        end;
        if nonzero(out.s) & !written[sl] then
          rej_ok[sl] := true;
        end;
      end;
    end;
    for i : dstage_t do
      if i > 0 then
        dec[sl][DECODE_LAT - i] := dec[sl][DECODE_LAT - 1 - i];
      end;
    end;
    if iss[sl] then
      dec[sl][0].valid := true;
      dec[sl][0].gen := iss_gen[sl];
      dec[sl][0].s := readv[sl];
      dec[sl][0].limit := old_retired;
    else
      clear_decode(dec[sl][0]);
    end;
    iss[sl] := issue[sl];
    if issue[sl] then
      iss_gen[sl] := old_gen[sl];
    else
      undefine iss_gen[sl];
    end;
  end;
  if keep_n = 2 then
    if keep[0].s.b & keep[1].s.b & keep[0].slot != keep[1].slot &
       rq_n = 0 then
      cover "both codewords through b correct it in one cycle" true;
    end;
  end;

  -- validation in queue order, each against the state left by the earlier
  -- ones; a result waits until its carrier holds a credit for every write
  done_n := 0;
  stall := false;
  flip_only := false;
  for k : 0..VALIDATE_MAX - 1 do
    if k < keep_n & !stall then
      r := keep[k];
      h := r.slot;
      o := 1 - h;
      if credit_left[h] = 0 then
        stall := true;
      end;
      if r.s.b & judge_cross[o] & credit_left[o] = 0 then
        stall := true;
      end;
      if r.s.b & ft_left = 0 then
        stall := true;
      end;
      if flips(r.s) > flip_left then
        flip_only := !stall;
        stall := true;
      end;
      if !stall then
        done_n := done_n + 1;
        -- the window of the previous cycle, the change bits of this one
        pass := r.gen = judge_gen[h] & judge_open[h] &
                !(r.s.b & judge_retired) & !change[h] & !change_set[h];
        if pass then
          flip_left := flip_left - flips(r.s);
          if r.s.b then
            assert err_b "bit b flipped without an error";
            err_b := false;
            fq_n := fq_n + 1;
            ft_left := ft_left - 1;
            if old_retired then
              cover "flip of b applied in the cycle after b retired" true;
            end;
            if judge_cross[o] then
              assert judge_gen[o] = old_gen[o]
                "crossing stamped with a generation its slot no longer holds";
              cross.b := true;
              cross.p := false;
              push_write(o, judge_gen[o], cross);
              credit_left[o] := credit_left[o] - 1;
              if old_iss[o] then
                cover "change bit set and cleared by an issue in one cycle" true;
              end;
              if h = 1 then
                cover "crossing delta into X judged in the cycle X leaves"
                  ev = 1;
              end;
              if h = 0 then
                cover "crossing delta into the forming set"
                  old_phase[1] = FORMING;
              end;
              change_set[o] := true;
            elsif h = 1 then
              cover "left-half flip with no crossing in the cycle after X left"
                judge_gen[0] != win_gen[0];
            end;
          end;
          if r.s.p then
            assert err_p[h] "private bit flipped without an error";
            err_p[h] := false;
          end;
          if h = 0 then
            cover "result of X applied in the cycle X leaves" ev = 1;
          end;
          push_write(h, r.gen, r.s);
          credit_left[h] := credit_left[h] - 1;
          change_set[h] := true;
        else
          if r.gen = judge_gen[h] & judge_open[h] then
            set_dirty[h] := true;
            if !skip_off then
              cover "discarded result sets dirty" true;
            end;
          end;
        end;
        release[h] := true;
      end;
    end;
  end;
  if done_n = 2 then
    cover "two results validated in one cycle" true;
    cover "two results through b judged in one cycle"
      keep[0].s.b & keep[1].s.b;
  end;
  rq_n := keep_n - done_n;
  for k : 0..1 do
    if k < rq_n then
      rq[k] := keep[k + done_n];
    else
      undefine rq[k];
    end;
  end;

  -- change bits: a set wins over the clear of an issue
  for sl : slot_t do
    if change_set[sl] then
      change[sl] := true;
    end;
  end;

  -- flip budget: the head result held by it alone, then the accrual
  if flip_only & done_n > 0 then
    flip_held := 1;
  elsif flip_only then
    cover "head result held by the flip budget" true;
    assert flip_held < FLIP_HOLD_MAX "head held by the flip budget past its bound";
    flip_held := flip_held + 1;
  else
    flip_held := 0;
  end;
  flip_next := 0;
  if rq_n > 0 then
    flip_next := flip_left + FLIP_SHARE;
    if spare then
      flip_next := flip_next + FLIP_SHARE;
    end;
  end;
  if flip_next > FLIP_BANK then
    flip_credit := FLIP_BANK;
  else
    flip_credit := flip_next;
  end;

  -- credits: taken at validation, returned the cycle after the entry leaves
  for sl : slot_t do
    sd_credit[sl] := credit_left[sl];
    if old_bank[sl].credit_back then
      assert sd_credit[sl] < SD_CREDITS "syndrome credit above its start";
      sd_credit[sl] := sd_credit[sl] + 1;
    end;
  end;
  ft_credit := ft_left;
  if old_ft_back then
    assert ft_credit < FT_CREDITS "flip credit above its start";
    ft_credit := ft_credit + 1;
  end;

  -- flip bank of b: one toggle per cycle unless the row traffic holds it
  ft_credit_back := false;
  if ft_queue > 0 & !busy then
    fp_b := !fp_b;
    ft_queue := ft_queue - 1;
    ft_credit_back := true;
  end;
  if ft_offer then
    assert ft_queue < FT_CREDITS "flip queue overflow";
    ft_queue := ft_queue + 1;
  end;

  -- kb_sched bitmaps: a set wins over a clear, and a leave over both
  leaving[1] := activate[0] & phase[0] = FORMING;
  for sl : slot_t do
    if leaving[sl] then
      dirty[sl] := false;
    elsif set_dirty[sl] then
      dirty[sl] := true;
    elsif clear_dirty[sl] then
      dirty[sl] := false;
    end;
    if release[sl] then
      assert inflight[sl] "release of a codeword not in flight";
      inflight[sl] := false;
    end;
  end;

  -- window facts of this cycle for the judgment of the next
  for sl : slot_t do
    judge_open[sl] := phase[sl] = ACTIVE & !leaving[sl];
    judge_cross[sl] := has_b[sl] & !leaving[sl];
    judge_gen[sl] := win_gen[sl];
  end;
  judge_retired := b_retired;

  -- window
  if activate[1] & phase[1] = FORMING then
    phase[1] := ACTIVE;
  end;
  if activate[0] & phase[0] = FORMING then
    phase[0] := ACTIVE;
    phase[1] := LEFT;
    has_b[1] := false;
    win_gen[1] := win_gen[1] + 1;
    rx_p[1] := false;
    err_p[1] := false;
    syn_written[1] := false;
    shadow[1] := zero();
    rej_ok[1] := false;
  end;
  if ev = 1 then
    phase[0] := FORMING;
    has_b[0] := false;
    win_gen[0] := win_gen[0] + 1;
    rx_p[0] := np;
    err_p[0] := np;
    syn_sent[0] := false;
    syn_written[0] := false;
    shadow[0] := zero();
    rej_ok[0] := false;
  end;
  if ev = 2 then
    b_retired := true;
  end;
end;
endruleset;

-- properties

invariant "at most one decode per codeword in flight"
  forall sl : slot_t do
    decodes(sl) <= 1 & (inflight[sl] = (decodes(sl) = 1))
  end;

invariant "syndrome credits are conserved"
  forall sl : slot_t do
    sd_credit[sl] + wq_n[sl] + bank[sl].n +
      (bank[sl].credit_back ? 1 : 0) = SD_CREDITS
  end;

invariant "flip credits are conserved"
  ft_credit + fq_n + ft_queue + (ft_credit_back ? 1 : 0) = FT_CREDITS;

invariant "the read-modify-write pipeline loses no delta"
  forall sl : slot_t do
    bank_idle(sl) -> shadow_matches(sl)
  end;

invariant "no delta lost"
  quiet() -> forall sl : slot_t do entry_matches(sl) end;

invariant "flip plane matches the corrections"
  quiet() -> fp_b = (rx_b != err_b);

invariant "nonzero active codeword is dirty, in flight or rejected unchanged"
  quiet() ->
    forall sl : slot_t do
      (phase[sl] = ACTIVE & !inflight[sl] & stored_nonzero(sl)) ->
        (dirty[sl] | rej_ok[sl])
    end;

liveness "every run can drain to the end of the window"
  quiet() & phase[1] = LEFT & !inflight[0];
