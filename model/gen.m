-- Generation protocol of cla_gen: stamping, live counts, credits, the write
-- interlock, COMMIT and in-order completion, one clock cycle per step.
--
-- Two table units. Unit 0 holds the per-generation word ROOT[g], a pointer to
-- one of two shared words. Unit 1 holds the shared words SHARED[k]. A lookup
-- of generation g reads ROOT[g] in slot 0 and SHARED[ROOT[g]] in slot 1, then
-- waits in the result FIFO until the consumer takes it. A unit applies its
-- pending operation only in a cycle in which its slot holds no lookup.
--
-- The BUG_ switches turn on faults that the unit testbench replays as
-- directed cases, and the other switches select the variants listed in
-- doc/gen_model.rst. Every switch is false in the model that make model runs.

const
  FIFO_DEPTH: 2;          -- result FIFO entries, and so credits
  QUEUE_DEPTH: 2;         -- operation queue in cla_gen
  KEY_SEQ_MOD: 3;         -- key sequence numbers, FIFO_DEPTH + 1
  OP_SEQ_MOD: 4;          -- operation sequence numbers, QUEUE_DEPTH + 2
  SHARE: 2;               -- forced slot once in SHARE cycles while an op waits

  KEYS_EVERY_CYCLE: false;       -- a key is offered in every cycle
  CONSUMER_ALWAYS_READY: false;  -- the consumer never stalls

  BUG_NO_INTERLOCK: false;       -- dispatch a write while LIVE[N] > 0
  BUG_EARLY_COMMIT: false;       -- COMMIT while an op is outstanding
  BUG_PIPELINED: false;          -- one op per unit outstanding, not one in all
  BUG_TAG_C: false;              -- host may tag a per-generation write with C
  BUG_NO_SHARE: false;           -- never force a slot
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

  kind_t: enum { WR_ROOT, WR_SHARED, RD_SHARED, COMMIT };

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
    case COMMIT:
      undefine new_op.addr;
      undefine new_op.data;
      host_cur := other(host_cur);
    end;
  end;

  -- key port ready, a function of this cycle's registers
  waiting := queue_count != 0 | any_outstanding();
  forced := waiting & share_count = SHARE - 1 & !BUG_NO_SHARE;
  key_ready := credits != 0 & !forced;

  -- unit returns of last cycle's applied operations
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
        error "COMMIT at a table unit";
      end;
      acc[u].applied := true;
    end;
  end;

  -- dispatch the queue head, in order
  dispatch := false;
  commit := false;
  if queue_count != 0 then
    head := queue[0];
    if head.kind = COMMIT then
      commit := !any_outstanding() | BUG_EARLY_COMMIT;
    else
      dispatch := !acc[op_unit(head)].valid & !outstanding[op_unit(head)] &
                  (!any_outstanding() | BUG_PIPELINED) &
                  (!is_write(head) | live[other(cur)] = 0 | BUG_NO_INTERLOCK);
    end;
  else
    undefine head;
  end;

  -- completions, in op order; a return frees its unit in the next cycle
  for u: unit_t do
    if ret_unit_valid[u] then
      assert outstanding[u] "return from a unit with nothing outstanding";
      assert ret_op[u].seq = next_done_seq "completion out of order";
      if ret_op[u].kind = RD_SHARED then
        assert ret_data[u] = ret_op[u].data "read returned stale data";
      end;
      next_done_seq := seq_inc(next_done_seq);
      outstanding[u] := false;
      clear_acc(acc[u]);
    end;
  end;

  cur_next := cur;
  if commit then
    assert head.seq = next_apply_seq "COMMIT before an earlier op was applied";
    assert head.seq = next_done_seq "COMMIT before an earlier op completed";
    next_apply_seq := seq_inc(next_apply_seq);
    next_done_seq := seq_inc(next_done_seq);
    cur_next := other(cur);
  end;

  if dispatch then
    acc[op_unit(head)].valid := true;
    acc[op_unit(head)].applied := false;
    acc[op_unit(head)].op := head;
    undefine acc[op_unit(head)].rdata;
    outstanding[op_unit(head)] := true;
  end;

  -- pop the head and take the new op
  if dispatch | commit then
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

-- Every queued operation, COMMIT included, can still complete.
liveness "operations drain"
  queue_count = 0 & !any_outstanding();
