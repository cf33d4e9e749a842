-- Counter update pipeline of cla_ctr, one clock edge per step

const
  NUM_CTRS: 2;
  COUNT_MOD: 3;             -- packet count modulo this, so counts wrap
  ADD: 1;                   -- forwarded or corrected count plus this request
  NEAR: 3;                  -- forwarding source, read 2 edges before the one at ADD
  WRITE: 4;                 -- written at this edge, 5 edges after the read
  FAR: 5;                   -- forwarding source, read 4 edges before the one at ADD
  SHARE: 2;                 -- forced pair once in SHARE slots while a host op waits
  GAP_MAX: 3;               -- while a scrub waits, a natural gap once in GAP_MAX slots
  HOST_BOUND: SHARE + 1;    -- edges a host op may wait for its free slots
  SCRUB_BOUND: GAP_MAX + 1; -- the same for a scrub

  -- Faults whose traces serve as directed cases of the unit testbench; all
  -- of them are off in the model that make model runs
  BUG_NO_FORWARD: false;       -- the add takes the SRAM data even when stale
  BUG_FORWARD_OTHER: false;    -- forward from the other copy's request
  BUG_NO_FAR: false;           -- no forwarding from the request 4 edges earlier
  BUG_FAR_FIRST: false;        -- the far source wins over the near one
  BUG_FORWARD_NO_WRITE: false; -- forward from a scrub that did not write back
  BUG_SCRUB_WRITES_BAD: false; -- a scrub writes back an uncorrectable word
  BUG_SINGLE_FORCE: false;     -- the forced share takes one slot, not two
  BUG_NO_PARITY_HOLD: false;   -- a waiting scrub gets no held slot

type
  copy_t: 0..1;
  ctr_t: 0..NUM_CTRS-1;
  count_t: 0..COUNT_MOD-1;
  err_t: 0..2;              -- none, correctable, uncorrectable
  stage_t: 0..FAR;
  share_t: 0..SHARE-1;
  gap_t: 0..GAP_MAX-1;
  wait_t: 0..HOST_BOUND + SCRUB_BOUND;

  -- every request is a read-modify-write; a CTR_RD sends one RD or CLR
  -- request to each copy
  kind_t: enum { HIT, RD, CLR, SCRUB };

  req_t: record
    valid: boolean;
    kind: kind_t;
    index: ctr_t;
    inject: err_t;            -- error that the write-back stores
    data: count_t;            -- count read or forwarded
    err: err_t;               -- error seen in the word read or forwarded
    result: count_t;          -- count written back
    out: count_t;             -- hit count, or the copy's share of the CTR_RD sum
    writes: boolean;          -- the request writes its word back (scrub: from ADD on)
    expect: count_t;          -- reference value of out
    expect_err: err_t;
  end;

  op_kind_t: enum { CTR_RD, CTR_RD_CLEAR, SCRUB_OP };

  acc_t: record
    valid: boolean;
    kind: op_kind_t;
    index: ctr_t;
    inject: err_t;
    need: array [copy_t] of boolean;  -- copies not yet read
    open: 0..2;                       -- requests read and not yet written
    wait: wait_t;
  end;

var
  phase: copy_t;                      -- copy of the slot sampled at the next edge
  mem: array [copy_t] of array [ctr_t] of count_t;
  upset: array [copy_t] of array [ctr_t] of err_t;
  pipe: array [stage_t] of req_t;     -- pipe[k] was read k + 1 edges ago
  acc: acc_t;

  -- cla_gen's side of the slot rules
  share_count: share_t;
  force_next: boolean;
  hold_next: boolean;
  busy_slots: gap_t;

  -- reference: each copy's count and stored error in slot order
  ghost: array [copy_t] of array [ctr_t] of count_t;
  ghost_err: array [copy_t] of array [ctr_t] of err_t;

function stage_copy(k: stage_t): copy_t;
begin
  return (phase + k + 1) % 2;
end;

function count_inc(c: count_t): count_t;
begin
  return (c + 1) % COUNT_MOD;
end;

procedure clear_req(var r: req_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_acc(var a: acc_t);
begin
  undefine a;
  a.valid := false;
end;

function waiting(): boolean;
begin
  return acc.valid & (acc.need[0] | acc.need[1]);
end;

function host_waiting(): boolean;
begin
  return waiting() & acc.kind != SCRUB_OP;
end;

function scrub_waiting(): boolean;
begin
  return waiting() & acc.kind = SCRUB_OP;
end;

function any_error(): boolean;
begin
  for c: copy_t do
    for i: ctr_t do
      if upset[c][i] != 0 | ghost_err[c][i] != 0 then
        return true;
      end;
    end;
  end;
  return false;
end;

function slot_forced(): boolean;
begin
  return force_next | (host_waiting() & share_count = SHARE - 1);
end;

-- reference: a scrub writes back only a word with a correctable error
function will_write(r: req_t): boolean;
begin
  return r.kind != SCRUB | r.expect_err = 1;
end;

-- a request that has read word (c, i) and will still write it
function write_pending(c: copy_t; i: ctr_t): boolean;
begin
  for k: stage_t do
    if k <= WRITE & pipe[k].valid & stage_copy(k) = c then
      if pipe[k].index = i & will_write(pipe[k]) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a forwarding source: a request of this index that writes
function forwards(r: req_t; i: ctr_t): boolean;
begin
  if !r.valid then
    return false;
  end;
  return r.index = i & (r.writes | BUG_FORWARD_NO_WRITE);
end;

-- a request of word (c, i) that has yet to form a fixed count (clear, restart)
function fixed_pending(c: copy_t; i: ctr_t): boolean;
begin
  for k: stage_t do
    if k <= ADD & pipe[k].valid & stage_copy(k) = c then
      if pipe[k].index = i & (pipe[k].kind = CLR | pipe[k].expect_err = 2) then
        return true;
      end;
    end;
  end;
  return false;
end;

startstate "reset"
begin
  phase := 0;
  for c: copy_t do
    for i: ctr_t do
      mem[c][i] := 0;
      upset[c][i] := 0;
      ghost[c][i] := 0;
      ghost_err[c][i] := 0;
    end;
  end;
  for k: stage_t do
    clear_req(pipe[k]);
  end;
  clear_acc(acc);
  share_count := 0;
  force_next := false;
  hold_next := false;
  busy_slots := 0;
end;

-- One edge. Inputs: a key for a counter, an operation arriving at the access
-- register, a cancel from cla_gen, and a bit error that appears in one word.
-- They are numbered: key 0 is none, key k a hit on counter k - 1. Op 0 is
-- none, ops 1 to 4 are CTR_RD (clear, counter), ops 5 to 8 CTR_RD of counter
-- 0 with a single or double injected error, ops 9 and 10 scrubs of counter
-- 0 in copy A or B. Flip 0 is none; flips 1 to 4 put a correctable or an
-- uncorrectable error into counter 0 of copy A or B. Errors and scrubs stay
-- on counter 0: the counters are alike, so counter 1 would add only renamed
-- states.
ruleset key: 0..NUM_CTRS; op: 0..10; cancel: boolean; flip: 0..4 do
rule "edge"
  (op = 0 | !acc.valid) &
  (!cancel | scrub_waiting()) &
  (flip = 0 | !any_error()) &
  -- cla_gen keeps keys out of forced and held slots, and while a scrub
  -- waits the key stream leaves a natural gap once in GAP_MAX slots
  (key = 0 | (!slot_forced() & !hold_next &
              !(scrub_waiting() & busy_slots = GAP_MAX - 1)))
==>
var
  hit: boolean;
  hit_index: ctr_t;
  op_kind: op_kind_t;
  op_index: ctr_t;
  op_copy: copy_t;
  op_inject: err_t;
  flip_copy: copy_t;
  flip_index: ctr_t;
  flip_err: err_t;
  host_wait: boolean;
  pair_start: boolean;
  ret: boolean;
  fwd: boolean;
  source: req_t;
  new_req: req_t;
  c: copy_t;
  i: ctr_t;
  shift: count_t;
begin
  hit := key != 0;
  hit_index := (key + 1) % 2;
  op_kind := CTR_RD;
  op_index := 0;
  op_copy := 0;
  op_inject := 0;
  if op >= 9 then
    op_kind := SCRUB_OP;
    op_copy := op - 9;
  elsif op >= 5 then
    op_inject := (op - 5) % 2 + 1;
    if op >= 7 then
      op_kind := CTR_RD_CLEAR;
    end;
  elsif op >= 1 then
    op_index := (op - 1) % 2;
    if op >= 3 then
      op_kind := CTR_RD_CLEAR;
    end;
  end;
  flip_index := 0;
  flip_copy := (flip + 1) % 2;
  flip_err := (flip + 1) / 2;

  host_wait := host_waiting();
  pair_start := host_wait & share_count = SHARE - 1 & !force_next;

  -- error in a stored word; a write already under way removes it
  if flip != 0 then
    upset[flip_copy][flip_index] := flip_err;
    if !write_pending(flip_copy, flip_index) then
      ghost_err[flip_copy][flip_index] := flip_err;
    end;
  end;

  -- the request read 5 edges ago writes its word; a host request is done
  if pipe[WRITE].valid then
    c := stage_copy(WRITE);
    if pipe[WRITE].writes then
      mem[c][pipe[WRITE].index] := pipe[WRITE].result;
      upset[c][pipe[WRITE].index] := pipe[WRITE].inject;
    end;
    if pipe[WRITE].kind != HIT then
      assert acc.valid & acc.open != 0 "host request without an open operation";
      acc.open := acc.open - 1;
    end;
  end;

  -- Forward the requests of this copy read 2 and 4 edges earlier, which
  -- write after our read; the nearer one is newer. A source passes on only
  -- the error it injected.
  if pipe[ADD].valid then
    fwd := false;
    if BUG_FORWARD_OTHER then
      source := pipe[NEAR - 1];
      fwd := forwards(source, pipe[ADD].index);
    elsif !BUG_NO_FORWARD then
      source := pipe[NEAR];
      fwd := forwards(source, pipe[ADD].index);
      if !BUG_NO_FAR & forwards(pipe[FAR], pipe[ADD].index) & (!fwd | BUG_FAR_FIRST) then
        source := pipe[FAR];
        fwd := true;
      end;
    end;
    if fwd then
      pipe[ADD].data := source.result;
      pipe[ADD].err := source.inject;
    end;
    assert pipe[ADD].err = pipe[ADD].expect_err "error flags of the wrong word";

    switch pipe[ADD].kind
    case HIT:
      if pipe[ADD].err = 2 then
        pipe[ADD].result := 1;
      else
        pipe[ADD].result := count_inc(pipe[ADD].data);
      end;
      pipe[ADD].out := pipe[ADD].result;
      pipe[ADD].writes := true;
    case RD, CLR:
      if pipe[ADD].err = 2 then
        pipe[ADD].out := 0;
      else
        pipe[ADD].out := pipe[ADD].data;
      end;
      pipe[ADD].result := pipe[ADD].out;
      if pipe[ADD].kind = CLR then
        pipe[ADD].result := 0;
      end;
      pipe[ADD].writes := true;
    case SCRUB:
      pipe[ADD].writes := pipe[ADD].err = 1 | (pipe[ADD].err = 2 & BUG_SCRUB_WRITES_BAD);
      if pipe[ADD].err != 2 then
        pipe[ADD].out := pipe[ADD].data;
        pipe[ADD].result := pipe[ADD].data;
      elsif BUG_SCRUB_WRITES_BAD then
        pipe[ADD].result := 0;
      end;
    end;
    if pipe[ADD].kind != SCRUB | pipe[ADD].err != 2 then
      assert pipe[ADD].out = pipe[ADD].expect "count differs from the hits in slot order";
    end;
    undefine pipe[ADD].data;
    undefine pipe[ADD].err;
    undefine pipe[ADD].out;
    undefine pipe[ADD].expect;
    if pipe[ADD].kind != SCRUB then
      undefine pipe[ADD].expect_err;
    end;
  end;

  -- Return once the last request has written. The RTL returns two edges
  -- later, after the sum; an earlier return only lets the next operation
  -- arrive sooner, which the model allows at any later edge as well.
  ret := acc.valid & !acc.need[0] & !acc.need[1] & acc.open = 0;
  if waiting() then
    assert acc.wait < (acc.kind = SCRUB_OP ? SCRUB_BOUND : HOST_BOUND)
      "operation waited past its bound";
    acc.wait := acc.wait + 1;
  end;
  if ret then
    clear_acc(acc);
  end;

  -- a cancel drops a scrub that has not read; the return follows at the next edge
  if cancel & scrub_waiting() then
    acc.need[0] := false;
    acc.need[1] := false;
  end;

  -- new slot: a key, or the access register's request in a free slot
  for k: stage_t do
    if k != 0 then
      pipe[FAR + 1 - k] := pipe[FAR - k];
    end;
  end;
  clear_req(new_req);
  if hit then
    new_req.valid := true;
    new_req.kind := HIT;
    new_req.index := hit_index;
    new_req.inject := 0;
  elsif acc.valid & acc.need[phase] then
    new_req.valid := true;
    new_req.index := acc.index;
    new_req.inject := acc.inject;
    switch acc.kind
    case CTR_RD_CLEAR:
      new_req.kind := CLR;
    case CTR_RD:
      new_req.kind := RD;
    case SCRUB_OP:
      new_req.kind := SCRUB;
    end;
    acc.need[phase] := false;
    acc.open := acc.open + 1;
  end;

  -- the SRAM read, and the reference in slot order
  if new_req.valid then
    c := phase;
    i := new_req.index;
    new_req.err := upset[c][i];
    if upset[c][i] != 2 then
      new_req.data := mem[c][i];
    end;
    new_req.expect_err := ghost_err[c][i];
    switch new_req.kind
    case HIT:
      if ghost_err[c][i] = 2 then
        ghost[c][i] := 1;
      else
        ghost[c][i] := count_inc(ghost[c][i]);
      end;
      new_req.expect := ghost[c][i];
    case RD, CLR:
      new_req.expect := 0;
      if ghost_err[c][i] != 2 then
        new_req.expect := ghost[c][i];
      end;
      ghost[c][i] := new_req.expect;
      if new_req.kind = CLR then
        ghost[c][i] := 0;
      end;
    case SCRUB:
      if ghost_err[c][i] != 2 then
        new_req.expect := ghost[c][i];
      end;
    end;
    if will_write(new_req) then
      ghost_err[c][i] := new_req.inject;
    end;
  end;
  pipe[0] := new_req;

  -- next edge's slot rules
  force_next := pair_start & !BUG_SINGLE_FORCE;
  if host_wait & share_count != SHARE - 1 then
    share_count := share_count + 1;
  else
    share_count := 0;
  end;
  hold_next := scrub_waiting() & !hit & !acc.need[phase] & !BUG_NO_PARITY_HOLD;
  if scrub_waiting() & hit then
    busy_slots := busy_slots + 1;
  else
    busy_slots := 0;
  end;

  -- new operation
  if op != 0 then
    acc.valid := true;
    acc.kind := op_kind;
    acc.index := op_index;
    acc.inject := op_inject;
    acc.open := 0;
    acc.wait := 0;
    if op_kind = SCRUB_OP then
      acc.need[op_copy] := true;
      acc.need[1 - op_copy] := false;
    else
      acc.need[0] := true;
      acc.need[1] := true;
    end;
  end;

  phase := 1 - phase;

  -- Only differences within one word matter, so every count of a word is
  -- shifted to make its reference count zero. States that differ by such a
  -- shift are then one state. A word waits while a request that sets it to
  -- a fixed value (clear, restart) has not formed its count.
  for c2: copy_t do
    for i2: ctr_t do
      shift := 0;
      if !fixed_pending(c2, i2) then
        shift := (COUNT_MOD - ghost[c2][i2]) % COUNT_MOD;
      end;
      mem[c2][i2] := (mem[c2][i2] + shift) % COUNT_MOD;
      for k: stage_t do
        if pipe[k].valid & stage_copy(k) = c2 then
          if pipe[k].index = i2 then
            if !isundefined(pipe[k].data) then
              pipe[k].data := (pipe[k].data + shift) % COUNT_MOD;
            end;
            if !isundefined(pipe[k].result) then
              pipe[k].result := (pipe[k].result + shift) % COUNT_MOD;
            end;
            if !isundefined(pipe[k].expect) then
              pipe[k].expect := (pipe[k].expect + shift) % COUNT_MOD;
            end;
          end;
        end;
      end;
      ghost[c2][i2] := (ghost[c2][i2] + shift) % COUNT_MOD;
    end;
  end;
end;
end;

invariant "an idle word holds its copy's count"
  forall c: copy_t do
    forall i: ctr_t do
      write_pending(c, i) |
      (upset[c][i] = ghost_err[c][i] & (upset[c][i] = 2 | mem[c][i] = ghost[c][i]))
    end
  end;

invariant "host requests in flight belong to an open operation"
  forall k: stage_t do
    !pipe[k].valid | pipe[k].kind = HIT | k > WRITE | (acc.valid & acc.open != 0)
  end;

liveness "access register drains"
  !acc.valid;

cover "hit forwarded from the near hit"
  pipe[ADD].valid & pipe[ADD].kind = HIT & forwards(pipe[NEAR], pipe[ADD].index) &
  pipe[NEAR].kind = HIT;

cover "hit forwarded from the far hit"
  pipe[ADD].valid & pipe[ADD].kind = HIT & !forwards(pipe[NEAR], pipe[ADD].index) &
  forwards(pipe[FAR], pipe[ADD].index) & pipe[FAR].kind = HIT;

cover "near and far sources both present"
  pipe[ADD].valid & forwards(pipe[NEAR], pipe[ADD].index) &
  forwards(pipe[FAR], pipe[ADD].index);

cover "hit forwarded from a read-and-clear"
  pipe[ADD].valid & pipe[ADD].kind = HIT & forwards(pipe[NEAR], pipe[ADD].index) &
  pipe[NEAR].kind = CLR;

cover "read-and-clear forwarded from a hit"
  pipe[ADD].valid & pipe[ADD].kind = CLR & forwards(pipe[NEAR], pipe[ADD].index) &
  pipe[NEAR].kind = HIT;

cover "scrub write-back forwarded to a hit"
  pipe[ADD].valid & pipe[ADD].kind = HIT & pipe[NEAR].valid & pipe[NEAR].kind = SCRUB &
  forwards(pipe[NEAR], pipe[ADD].index);

cover "hit forwarded from an injected double error"
  pipe[ADD].valid & pipe[ADD].kind = HIT & forwards(pipe[NEAR], pipe[ADD].index) &
  pipe[NEAR].inject = 2;

cover "hit meets an uncorrectable counter"
  pipe[ADD].valid & pipe[ADD].kind = HIT & pipe[ADD].expect_err = 2;

cover "read-and-clear meets an uncorrectable counter"
  pipe[ADD].valid & pipe[ADD].kind = CLR & pipe[ADD].expect_err = 2;
