-- Generation protocol of cla_gen: stamping, live counts, credits, the write
-- interlock, COMMIT and in-order completion, one clock cycle per step.
--
-- Two table units. Unit 0 holds the per-generation word ROOT[g], a pointer to
-- one of two shared words. Unit 1 holds the shared words SHARED[k]. A lookup
-- of generation g reads ROOT[g] in slot 0 and SHARED[ROOT[g]] in slot 1, then
-- waits in the result FIFO until the consumer takes it. A unit applies its
-- pending operation only in a cycle in which its slot holds no lookup.
--
-- A counter read goes to a third unit on a side path. It holds no table
-- word and applies in a cycle without a lookup in slot 1. Writes and COMMITs
-- may pass it, up to PASS_MAX of them, and their completions are held until
-- the read has completed. The queue has one entry here, because with two
-- the side path took the model past five minutes.
--
-- The BUG_ switches turn on faults that the unit testbench replays as
-- directed cases, and the other switches select the variants listed in
-- doc/gen_model.rst. Every switch is false in the model that make model runs.

const
  FIFO_DEPTH: 2;          -- result FIFO entries, and so credits
  QUEUE_DEPTH: 1;         -- operation queue in cla_gen (2 in the RTL)
  KEY_SEQ_MOD: 3;         -- key sequence numbers, FIFO_DEPTH + 1
  PASS_MAX: 2;            -- ops that may pass a counter read (3 in the RTL)
  OP_SEQ_MOD: 5;          -- operation sequence numbers, QUEUE_DEPTH + PASS_MAX + 2
  SHARE: 2;               -- forced slot once in SHARE cycles while an op waits

  KEYS_EVERY_CYCLE: false;       -- a key is offered in every cycle
  CONSUMER_ALWAYS_READY: false;  -- the consumer never stalls

  BUG_NO_INTERLOCK: false;       -- dispatch a write while LIVE[N] > 0
  BUG_EARLY_COMMIT: false;       -- COMMIT while an op is outstanding
  BUG_PIPELINED: false;          -- one op per unit outstanding, not one in all
  BUG_TAG_C: false;              -- host may tag a per-generation write with C
  BUG_NO_SHARE: false;           -- never force a slot
  BUG_PASS_READ: false;          -- a table read may pass a counter read
  STAMP_AFTER_COMMIT: false;     -- a key in the COMMIT cycle takes the new generation

type
  gen_t: 0..1;
  unit_t: 0..1;
  bit_t: 0..1;
  seq_t: 0..OP_SEQ_MOD-1;
  key_seq_t: 0..KEY_SEQ_MOD-1;
  live_t: 0..FIFO_DEPTH;
  count_t: 0..FIFO_DEPTH;
  fifo_idx_t: 0..FIFO_DEPTH-1;
  queue_idx_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  share_t: 0..SHARE-1;
  pass_t: 0..PASS_MAX;
  pass_idx_t: 0..PASS_MAX-1;

  kind_t: enum { WR_ROOT, WR_SHARED, RD_SHARED, RD_CTR, COMMIT };

  -- addr: generation tag of WR_ROOT, word of WR_SHARED and RD_SHARED
  -- data: write data, or the value a read must return
  op_t: record
    kind: kind_t;
    addr: bit_t;
    data: bit_t;
    seq: seq_t;
  end;

  key_t: record
    valid: boolean;
    gen: gen_t;
    seq: key_seq_t;
    ptr: bit_t;           -- ROOT word read in slot 0
  end;

  acc_t: record
    valid: boolean;
    applied: boolean;     -- return pulse in the next cycle
    op: op_t;
    rdata: bit_t;
  end;

  snap_t: record
    ptr: bit_t;
    data: bit_t;
  end;

var
  -- key port and pipeline
  credits: count_t;
  slot: array [unit_t] of key_t;
  fifo: array [fifo_idx_t] of key_t;
  fifo_count: count_t;
  next_key_seq: key_seq_t;
  next_leave_seq: key_seq_t;

  -- cla_gen
  cur: gen_t;
  live: array [gen_t] of live_t;
  queue: array [queue_idx_t] of op_t;
  queue_count: queue_count_t;
  outstanding: array [unit_t] of boolean;
  share_count: share_t;
  side: acc_t;                    -- counter read on the side path
  passed: pass_t;                 -- ops that passed it, not yet completed
  main_pass: boolean;             -- the outstanding table op passed it
  held: array [pass_idx_t] of seq_t;  -- returned, completion held
  held_count: pass_t;

  -- table units
  acc: array [unit_t] of acc_t;
  root: array [gen_t] of bit_t;
  shared: array [bit_t] of bit_t;

  -- reference: host shadow and epoch snapshots
  host_cur: gen_t;
  host_root: array [gen_t] of bit_t;
  host_shared: array [bit_t] of bit_t;
  next_op_seq: seq_t;
  next_apply_seq: seq_t;
  next_done_seq: seq_t;
  snap: array [gen_t] of snap_t;

function other(g: gen_t): gen_t;
begin
  return 1 - g;
end;

function seq_inc(s: seq_t): seq_t;
begin
  return (s + 1) % OP_SEQ_MOD;
end;

function key_seq_inc(s: key_seq_t): key_seq_t;
begin
  return (s + 1) % KEY_SEQ_MOD;
end;

function op_unit(op: op_t): unit_t;
begin
  if op.kind = WR_ROOT then
    return 0;
  end;
  return 1;
end;

function is_write(op: op_t): boolean;
begin
  return op.kind = WR_ROOT | op.kind = WR_SHARED;
end;

function any_outstanding(): boolean;
begin
  return outstanding[0] | outstanding[1];
end;

function passing(): boolean;
begin
  return side.valid | passed != 0;
end;

function stamped_keys(g: gen_t): live_t;
var
  count: 0..FIFO_DEPTH + 2;
begin
  count := 0;
  for u: unit_t do
    if slot[u].valid then
      if slot[u].gen = g then
        count := count + 1;
      end;
    end;
  end;
  for i: fifo_idx_t do
    if i < fifo_count then
      if fifo[i].gen = g then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

procedure clear_key(var k: key_t);
begin
  undefine k;
  k.valid := false;
end;

procedure clear_acc(var a: acc_t);
begin
  undefine a;
  a.valid := false;
  a.applied := false;
end;

startstate "reset"
begin
  credits := FIFO_DEPTH;
  for u: unit_t do
    clear_key(slot[u]);
    clear_acc(acc[u]);
    outstanding[u] := false;
  end;
  for i: fifo_idx_t do
    clear_key(fifo[i]);
  end;
  fifo_count := 0;
  next_key_seq := 0;
  next_leave_seq := 0;

  cur := 0;
  for g: gen_t do
    live[g] := 0;
    root[g] := 0;
    host_root[g] := 0;
  end;
  for k: bit_t do
    shared[k] := 0;
    host_shared[k] := 0;
  end;
  undefine queue;
  queue_count := 0;
  share_count := 0;
  clear_acc(side);
  passed := 0;
  main_pass := false;
  undefine held;
  held_count := 0;

  host_cur := 0;
  next_op_seq := 0;
  next_apply_seq := 0;
  next_done_seq := 0;
  undefine snap;
  snap[0].ptr := 0;
  snap[0].data := 0;
end;

-- One clock cycle. The inputs of the cycle are the key offer, the consumer's
-- ready and the operation the command engine hands over (push = false: none).
ruleset offer: boolean; consumer_ready: boolean; push: boolean; kind: kind_t;
        addr: bit_t; data: bit_t do
rule "cycle"
  (offer | !KEYS_EVERY_CYCLE) &
  (consumer_ready | !CONSUMER_ALWAYS_READY) &
  (push | (kind = WR_ROOT & addr = 0 & data = 0)) &
  (!push | queue_count < QUEUE_DEPTH) &
  -- fields an op does not take stay at zero
  (!push | kind = WR_ROOT | kind = WR_SHARED | data = 0) &
  (!push | kind != COMMIT | addr = 0) &
  (!push | kind != RD_CTR | addr = 0) &
  (!push | kind != WR_ROOT | addr = 0 | BUG_TAG_C) &
  -- the host writes shared words only out of the current generation's reach
  (!push | kind != WR_SHARED | addr != host_root[host_cur])
==>
var
  waiting: boolean;
  forced: boolean;
  key_ready: boolean;
  leave: boolean;
  head: op_t;
  dispatch: boolean;
  commit: boolean;
  new_op: op_t;
  tag: gen_t;
  ret_unit_valid: array [unit_t] of boolean;
  ret_op: array [unit_t] of op_t;
  ret_data: array [unit_t] of bit_t;
  side_ret: boolean;
  held_emit: boolean;
  emitted: 0..2;
  was_passing: boolean;
  dispatch_side: boolean;
  leaving: key_t;
  stamped: key_t;
  cur_next: gen_t;
begin
  -- host side: legal operations only, checked against the host shadow
  if push then
    new_op.kind := kind;
    new_op.seq := next_op_seq;
    new_op.addr := addr;
    new_op.data := data;
    switch kind
    case WR_ROOT:
      -- the command engine refuses a tag equal to C at this point in the ring
      tag := other(host_cur);
      if BUG_TAG_C then
        tag := addr;
      end;
      new_op.addr := tag;
      host_root[tag] := data;
    case WR_SHARED:
      host_shared[addr] := data;
    case RD_SHARED:
      new_op.data := host_shared[addr];
    case RD_CTR:
      undefine new_op.addr;
      undefine new_op.data;
    case COMMIT:
      undefine new_op.addr;
      undefine new_op.data;
      host_cur := other(host_cur);
    end;
  end;

  -- key port ready, a function of this cycle's registers
  waiting := queue_count != 0 | any_outstanding() | side.valid;
  forced := waiting & share_count = SHARE - 1 & !BUG_NO_SHARE;
  key_ready := credits != 0 & !forced;

  -- unit returns of last cycle's applied operations
  side_ret := side.valid & side.applied;
  held_emit := held_count != 0 & !side.valid;
  was_passing := passing();
  for u: unit_t do
    ret_unit_valid[u] := acc[u].valid & acc[u].applied;
    if ret_unit_valid[u] then
      ret_op[u] := acc[u].op;
      if is_write(acc[u].op) then
        undefine ret_data[u];
      else
        ret_data[u] := acc[u].rdata;
      end;
    else
      undefine ret_op[u];
      undefine ret_data[u];
    end;
  end;

  -- result port
  leave := fifo_count != 0 & consumer_ready;
  if leave then
    leaving := fifo[0];
    assert leaving.valid "FIFO head without a key";
    assert leaving.seq = next_leave_seq "result out of key order";
    assert live[leaving.gen] != 0 "LIVE underflow";
  else
    undefine leaving;
  end;

  -- lookups read their words: slot 0 the root, slot 1 the shared word
  if slot[0].valid then
    assert root[slot[0].gen] = snap[slot[0].gen].ptr
      "lookup read a root outside its epoch";
  end;
  if slot[1].valid then
    assert shared[slot[1].ptr] = snap[slot[1].gen].data
      "lookup read a shared word outside its epoch";
  end;

  -- units apply in a cycle in which their slot holds no lookup
  for u: unit_t do
    if acc[u].valid & !acc[u].applied & !slot[u].valid then
      assert acc[u].op.seq = next_apply_seq "operation applied out of ring order";
      next_apply_seq := seq_inc(next_apply_seq);
      switch acc[u].op.kind
      case WR_ROOT:
        assert live[other(cur)] = 0 "write applied while LIVE[N] > 0";
        assert acc[u].op.addr = other(cur) "per-generation write tagged C";
        root[acc[u].op.addr] := acc[u].op.data;
      case WR_SHARED:
        assert live[other(cur)] = 0 "write applied while LIVE[N] > 0";
        shared[acc[u].op.addr] := acc[u].op.data;
      case RD_SHARED:
        acc[u].rdata := shared[acc[u].op.addr];
      else
        error "COMMIT or counter read at a table unit";
      end;
      acc[u].applied := true;
    end;
  end;
  if side.valid & !side.applied & !slot[1].valid then
    side.applied := true;
  end;

  -- dispatch the queue head, in order. A counter read goes to the side path
  -- once no table op is out; a read waits while anything passes it.
  dispatch := false;
  dispatch_side := false;
  commit := false;
  if queue_count != 0 then
    head := queue[0];
    if head.kind = COMMIT then
      commit := (!any_outstanding() | BUG_EARLY_COMMIT) & passed < PASS_MAX;
    elsif head.kind = RD_CTR then
      dispatch_side := !side.valid & !any_outstanding() & !was_passing;
    else
      dispatch := !acc[op_unit(head)].valid & !outstanding[op_unit(head)] &
                  (!any_outstanding() | BUG_PIPELINED) &
                  (!is_write(head) | live[other(cur)] = 0 | BUG_NO_INTERLOCK) &
                  (is_write(head) ? passed < PASS_MAX : !was_passing | BUG_PASS_READ);
    end;
  else
    undefine head;
  end;

  -- completions, in op order: the side read's, then the held ones one a
  -- cycle, and a table op that passed nothing straight away. A return frees
  -- its unit in the next cycle.
  emitted := 0;
  if side_ret then
    assert side.op.seq = next_done_seq "counter read completed out of order";
    next_done_seq := seq_inc(next_done_seq);
    emitted := emitted + 1;
    clear_acc(side);
  end;
  if held_emit then
    assert held[0] = next_done_seq "held completion out of order";
    next_done_seq := seq_inc(next_done_seq);
    emitted := emitted + 1;
    for i: pass_idx_t do
      if i + 1 < held_count then
        held[i] := held[i + 1];
      else
        undefine held[i];
      end;
    end;
    held_count := held_count - 1;
    passed := passed - 1;
  end;
  for u: unit_t do
    if ret_unit_valid[u] then
      assert outstanding[u] "return from a unit with nothing outstanding";
      if ret_op[u].kind = RD_SHARED then
        assert ret_data[u] = ret_op[u].data "read returned stale data";
      end;
      if main_pass then
        held[held_count] := ret_op[u].seq;
        held_count := held_count + 1;
      else
        assert ret_op[u].seq = next_done_seq "completion out of order";
        next_done_seq := seq_inc(next_done_seq);
        emitted := emitted + 1;
      end;
      outstanding[u] := false;
      clear_acc(acc[u]);
    end;
  end;

  cur_next := cur;
  if commit then
    assert head.seq = next_apply_seq "COMMIT before an earlier op was applied";
    next_apply_seq := seq_inc(next_apply_seq);
    if was_passing then
      held[held_count] := head.seq;
      held_count := held_count + 1;
      passed := passed + 1;
    else
      assert head.seq = next_done_seq "COMMIT before an earlier op completed";
      next_done_seq := seq_inc(next_done_seq);
      emitted := emitted + 1;
    end;
    cur_next := other(cur);
  end;
  assert emitted <= 1 "two completions in one cycle";

  if dispatch then
    acc[op_unit(head)].valid := true;
    acc[op_unit(head)].applied := false;
    acc[op_unit(head)].op := head;
    undefine acc[op_unit(head)].rdata;
    outstanding[op_unit(head)] := true;
    main_pass := was_passing;
    if was_passing then
      assert is_write(head) "a read passed a counter read";
      passed := passed + 1;
    end;
  end;

  -- a counter read is ordered against table ops where it is dispatched
  if dispatch_side then
    assert head.seq = next_apply_seq "counter read dispatched ahead of an earlier op";
    next_apply_seq := seq_inc(next_apply_seq);
    side.valid := true;
    side.applied := false;
    side.op := head;
  end;

  -- pop the head and take the new op
  if dispatch | dispatch_side | commit then
    for i: queue_idx_t do
      if i < QUEUE_DEPTH - 1 then
        queue[i] := queue[i + 1];
      end;
    end;
    undefine queue[QUEUE_DEPTH - 1];
    queue_count := queue_count - 1;
  end;
  if push then
    next_op_seq := seq_inc(next_op_seq);
    queue[queue_count] := new_op;
    queue_count := queue_count + 1;
  end;

  -- result FIFO pop, pipeline shift and push
  if leave then
    live[leaving.gen] := live[leaving.gen] - 1;
    next_leave_seq := key_seq_inc(next_leave_seq);
    for i: fifo_idx_t do
      if i < FIFO_DEPTH - 1 then
        fifo[i] := fifo[i + 1];
      end;
    end;
    clear_key(fifo[FIFO_DEPTH - 1]);
    fifo_count := fifo_count - 1;
  end;
  if slot[1].valid then
    assert fifo_count < FIFO_DEPTH "result FIFO overflow";
    fifo[fifo_count] := slot[1];
    undefine fifo[fifo_count].ptr;
    fifo_count := fifo_count + 1;
  end;
  slot[1] := slot[0];
  if slot[0].valid then
    slot[1].ptr := root[slot[0].gen];
  end;

  -- key port: a key accepted now is stamped with this cycle's C, so a
  -- COMMIT in this cycle counts from the next key
  if offer & key_ready then
    assert credits != 0 "key accepted without a credit";
    stamped.valid := true;
    stamped.seq := next_key_seq;
    stamped.gen := cur;
    if STAMP_AFTER_COMMIT then
      stamped.gen := cur_next;
    end;
    undefine stamped.ptr;
    assert live[stamped.gen] < FIFO_DEPTH "LIVE overflow";
    live[stamped.gen] := live[stamped.gen] + 1;
    slot[0] := stamped;
    next_key_seq := key_seq_inc(next_key_seq);
    credits := credits - 1;
  else
    clear_key(slot[0]);
  end;
  if leave then
    credits := credits + 1;
  end;

  -- forced share count
  if waiting & !BUG_NO_SHARE then
    share_count := (share_count + 1) % SHARE;
  else
    share_count := 0;
  end;

  -- COMMIT: the new generation's epoch starts with the words in force now.
  -- The snapshot of a drained old generation is idle until its next COMMIT.
  if commit then
    cur := cur_next;
    snap[cur].ptr := root[cur];
    snap[cur].data := shared[root[cur]];
  end;
  if live[other(cur)] = 0 then
    undefine snap[other(cur)];
  end;

  -- renumber keys from the next result and ops from the next completion, so
  -- states that differ only in absolute sequence numbers are one state
  for u: unit_t do
    if slot[u].valid then
      slot[u].seq := (slot[u].seq + KEY_SEQ_MOD - next_leave_seq) % KEY_SEQ_MOD;
    end;
    if acc[u].valid then
      acc[u].op.seq := (acc[u].op.seq + OP_SEQ_MOD - next_done_seq) % OP_SEQ_MOD;
    end;
  end;
  if side.valid then
    side.op.seq := (side.op.seq + OP_SEQ_MOD - next_done_seq) % OP_SEQ_MOD;
  end;
  for i: pass_idx_t do
    if i < held_count then
      held[i] := (held[i] + OP_SEQ_MOD - next_done_seq) % OP_SEQ_MOD;
    end;
  end;
  if !outstanding[0] & !outstanding[1] then
    main_pass := false;
  end;
  for i: fifo_idx_t do
    if i < fifo_count then
      fifo[i].seq := (fifo[i].seq + KEY_SEQ_MOD - next_leave_seq) % KEY_SEQ_MOD;
    end;
  end;
  next_key_seq := (next_key_seq + KEY_SEQ_MOD - next_leave_seq) % KEY_SEQ_MOD;
  next_leave_seq := 0;
  for i: queue_idx_t do
    if i < queue_count then
      queue[i].seq := (queue[i].seq + OP_SEQ_MOD - next_done_seq) % OP_SEQ_MOD;
    end;
  end;
  next_op_seq := (next_op_seq + OP_SEQ_MOD - next_done_seq) % OP_SEQ_MOD;
  next_apply_seq := (next_apply_seq + OP_SEQ_MOD - next_done_seq) % OP_SEQ_MOD;
  next_done_seq := 0;
end;
end;

invariant "credits cover every key in flight"
  credits + fifo_count + (slot[0].valid ? 1 : 0) +
  (slot[1].valid ? 1 : 0) = FIFO_DEPTH;

invariant "LIVE counts the stamped keys"
  forall g: gen_t do
    live[g] = stamped_keys(g)
  end;

invariant "at most one operation outstanding"
  BUG_PIPELINED | !(outstanding[0] & outstanding[1]);

invariant "passed ops are out, held or a COMMIT"
  held_count <= passed &
  (passed = 0 | side.valid | held_count != 0 | (any_outstanding() & main_pass));

-- Every queued operation, COMMIT included, can still complete.
liveness "operations drain"
  queue_count = 0 & !any_outstanding() & !side.valid & held_count = 0;
