-- ============================================================================
-- spk_rx_counter.m : receive counter check and tag pipeline
-- ============================================================================
-- One stream, one sub-stream, two key sets and counters from 0 to 2. Each rule
-- is one clock cycle. A TLP is read in stage L, its counter is checked in
-- stage C, and its tag verdict comes two cycles later. A passed check leaves
-- the advance pending, and the pending advance is written to the table at the
-- next check. The frame of a TLP ends in the cycle of its check or later, and
-- no later than the cycle in which the next TLP enters L. A frame that ends
-- malformed drops the pending advance of its TLP. The read in L bypasses the
-- check made in the same cycle and the pending advance, and neither bypass
-- serves an advance that a malformed frame end drops in that cycle. An
-- attacker may replay any TLP already sent, with its valid tag, forge one
-- with a bad tag, or send either with a malformed frame.

const
  SUB_N:   1;
  SET_N:   2;
  CTR_MAX: 2;

type
  sub_t: 0..SUB_N-1;
  set_t: 0..SET_N-1;
  ctr_t: 0..CTR_MAX;
  -- CTR_MAX + 1 marks an exhausted sub-stream
  next_t: 0..CTR_MAX+1;

  slot_t: record
    valid:     boolean;
    sub:       sub_t;
    kset:      set_t;
    ctr:       ctr_t;
    good_tag:  boolean;
    malformed: boolean;
    genuine:   boolean;
    expected:  next_t;
    accepted:  boolean;
  end;

  pend_t: record
    valid: boolean;
    sub:   sub_t;
    kset:  set_t;
    value: next_t;
  end;

var
  sent:      array [sub_t] of array [set_t] of next_t;
  tx_set:    set_t;
  expect:    array [sub_t] of array [set_t] of next_t;
  pend:      pend_t;
  -- the pending advance belongs to the TLP whose frame is still open
  pend_open: boolean;
  -- the latest TLP's frame has not ended, and whether it will end malformed
  open:      boolean;
  open_bad:  boolean;
  stage_l:   slot_t;
  stage_c:   slot_t;
  stage_d1:  slot_t;
  stage_d2:  slot_t;
  failed:    boolean;
  released:  array [sub_t] of array [set_t] of array [ctr_t] of boolean;
  last_rel:  array [sub_t] of array [set_t] of next_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
procedure clear_slot(var s: slot_t);
begin
  s.valid := false;
  undefine s.sub;
  undefine s.kset;
  undefine s.ctr;
  undefine s.good_tag;
  undefine s.malformed;
  undefine s.genuine;
  undefine s.expected;
  undefine s.accepted;
end;

procedure clear_pend();
begin
  pend.valid := false;
  undefine pend.sub;
  undefine pend.kset;
  undefine pend.value;
  pend_open := false;
end;

function same_key(a: slot_t; u: sub_t; k: set_t): boolean;
begin
  return a.valid & a.sub = u & a.kset = k;
end;

function pend_key(u: sub_t; k: set_t): boolean;
begin
  return pend.valid & pend.sub = u & pend.kset = k;
end;

-- An accepted forged TLP with a well-formed frame, whose verdict will fail
-- the stream
function forged_in_flight(u: sub_t; k: set_t): boolean;
begin
  return (stage_d1.valid & stage_d1.accepted & !stage_d1.good_tag & !stage_d1.malformed
          & stage_d1.sub = u & stage_d1.kset = k)
       | (stage_d2.valid & stage_d2.accepted & !stage_d2.good_tag & !stage_d2.malformed
          & stage_d2.sub = u & stage_d2.kset = k);
end;

-- Release at the tag verdict: nothing of a failed or malformed TLP, and
-- nothing of a failed stream. A malformed TLP that passed its counter check
-- is dropped without failing the stream.
procedure verdict(s: slot_t);
begin
  if s.valid then
    if !s.accepted then
      failed := true;
    elsif s.malformed then
      -- dropped
    elsif !s.good_tag then
      failed := true;
    elsif !failed then
      assert !released[s.sub][s.kset][s.ctr] "counter accepted twice";
      assert (last_rel[s.sub][s.kset] = CTR_MAX + 1 & s.ctr = 0)
             | (last_rel[s.sub][s.kset] != CTR_MAX + 1 & s.ctr = last_rel[s.sub][s.kset] + 1)
             "released out of order";
      released[s.sub][s.kset][s.ctr] := true;
      last_rel[s.sub][s.kset] := s.ctr;
    end;
  end;
end;

-- One clock: verdict, C checks and writes the older pending advance, L reads
-- with the bypasses. frame_end ends the open frame in this cycle.
procedure clock(var input: slot_t; frame_end: boolean);
var lookup: boolean;
    accepted: boolean;
    drop: boolean;
    value: next_t;
begin
  -- events of the cycle, from the state before the clock
  lookup := stage_c.valid;
  accepted := lookup & stage_c.expected != CTR_MAX + 1 & stage_c.ctr = stage_c.expected;
  drop := false;
  if frame_end then
    drop := open_bad;
  end;

  -- read for the TLP entering L
  if input.valid then
    if accepted & !drop & same_key(stage_c, input.sub, input.kset) then
      value := stage_c.ctr + 1;
    elsif pend_key(input.sub, input.kset) & !(drop & !lookup) then
      value := pend.value;
    else
      value := expect[input.sub][input.kset];
    end;
    input.expected := value;
  end;

  -- Only a forged TLP ahead of it, which fails the stream, can move the
  -- counter past a genuine TLP
  if lookup & stage_c.genuine & !accepted then
    assert failed | forged_in_flight(stage_c.sub, stage_c.kset) "genuine TLP refused";
  end;

  verdict(stage_d2);
  stage_d2 := stage_d1;
  stage_d1 := stage_c;
  if lookup then
    stage_d1.accepted := accepted;
  end;

  -- the check writes the older pending advance and leaves its own
  if lookup then
    if pend.valid then
      expect[pend.sub][pend.kset] := pend.value;
    end;
    if accepted & !drop then
      pend.valid := true;
      pend.sub := stage_c.sub;
      pend.kset := stage_c.kset;
      pend.value := stage_c.ctr + 1;
      pend_open := !frame_end;
    else
      clear_pend();
    end;
  elsif drop then
    clear_pend();
  elsif frame_end then
    pend_open := false;
  end;

  if frame_end then
    open := false;
    undefine open_bad;
  end;

  stage_c := stage_l;
  stage_l := input;
  if input.valid then
    open := true;
    open_bad := input.malformed;
  end;
end;

-- A frame ends only after its TLP has left L, and a TLP enters L only once
-- the frame before it has ended or ends in the same cycle.
function end_ok(frame_end: boolean): boolean;
begin
  return !frame_end | (open & !stage_l.valid);
end;

function enter_ok(frame_end: boolean): boolean;
begin
  return end_ok(frame_end) & (!open | frame_end);
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
procedure reload();
begin
  for u: sub_t do
    for k: set_t do
      sent[u][k]     := 0;
      expect[u][k]   := 0;
      last_rel[u][k] := CTR_MAX + 1;
      for c: ctr_t do
        released[u][k][c] := false;
      end;
    end;
  end;
  tx_set := 0;
  clear_pend();
  failed := false;
end;

startstate "keys loaded, counters at zero"
begin
  reload();
  open := false;
  undefine open_bad;
  clear_slot(stage_l);
  clear_slot(stage_c);
  clear_slot(stage_d1);
  clear_slot(stage_d2);
end;

-- ----------------------------------------------------------------------------
-- Cycles
-- ----------------------------------------------------------------------------
ruleset e: boolean do

  -- After a failure the pipeline only drains, and the stream waits for teardown
  rule "idle cycle"
    end_ok(e)
    & (!failed | open | stage_l.valid | stage_c.valid | stage_d1.valid | stage_d2.valid)
  ==>
  var input: slot_t;
  begin
    clear_slot(input);
    clock(input, e);
  end;

  ruleset u: sub_t do
    rule "genuine TLP"
      enter_ok(e) & !failed & sent[u][tx_set] != CTR_MAX + 1
    ==>
    var input: slot_t;
    begin
      clear_slot(input);
      input.valid     := true;
      input.sub       := u;
      input.kset      := tx_set;
      input.ctr       := sent[u][tx_set];
      input.good_tag  := true;
      input.malformed := false;
      input.genuine   := true;
      sent[u][tx_set] := sent[u][tx_set] + 1;
      clock(input, e);
    end;
  end;

  ruleset u: sub_t; k: set_t; c: ctr_t; m: boolean do
    rule "replayed TLP"
      enter_ok(e) & !failed & c < sent[u][k]
    ==>
    var input: slot_t;
    begin
      clear_slot(input);
      input.valid     := true;
      input.sub       := u;
      input.kset      := k;
      input.ctr       := c;
      input.good_tag  := true;
      input.malformed := m;
      input.genuine   := false;
      clock(input, e);
    end;

    rule "forged TLP"
      enter_ok(e) & !failed
    ==>
    var input: slot_t;
    begin
      clear_slot(input);
      input.valid     := true;
      input.sub       := u;
      input.kset      := k;
      input.ctr       := c;
      input.good_tag  := false;
      input.malformed := m;
      input.genuine   := false;
      clock(input, e);
    end;
  end;

  -- The transmitter switches key set at a TLP boundary, in the same cycle
  ruleset k: set_t do
    rule "key-set switch"
      end_ok(e) & !failed & k != tx_set
    ==>
    var input: slot_t;
    begin
      tx_set := k;
      clear_slot(input);
      clock(input, e);
    end;
  end;

end;

-- Firmware tears the failed stream down and loads new keys and counters
rule "teardown and reload"
  failed & !open & !stage_l.valid & !stage_c.valid & !stage_d1.valid & !stage_d2.valid
==>
begin
  reload();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
-- The counter seen by the next read is the pending advance or the table.
function visible(u: sub_t; k: set_t): next_t;
begin
  if pend_key(u, k) then
    return pend.value;
  end;
  return expect[u][k];
end;

-- The visible counter advances at the counter check, before the tag verdict
-- and the frame end. It can run ahead of the transmitter only through a
-- forged TLP still in flight, whose verdict fails the stream, or through a
-- TLP whose frame is still open.
invariant "the counter runs ahead only behind a forged TLP or an open frame"
  failed | forall u: sub_t do forall k: set_t do
    visible(u, k) <= sent[u][k] | forged_in_flight(u, k) | (pend_open & pend_key(u, k))
  end end;

-- A malformed frame leaves no advance behind
invariant "a malformed TLP moves no counter"
  !(pend.valid & !pend_open & (stage_d1.valid & stage_d1.malformed & stage_d1.accepted
                               & same_key(stage_d1, pend.sub, pend.kset)
                               & pend.value = stage_d1.ctr + 1));

-- A stream that has not failed keeps accepting genuine traffic
liveness "genuine traffic is released"
  failed | forall u: sub_t do forall k: set_t do
    sent[u][k] = CTR_MAX + 1 -> last_rel[u][k] = CTR_MAX end end;
