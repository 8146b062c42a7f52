-- Reorder buffer allocation, arrival, admission, release and free pipeline

const
  NENT: 3;      -- row-table entries
  NSLOT: 2;     -- window slots
  NACC: 2;      -- accumulators
  NBAGS: 3;     -- bags in the run, two features in sample 0 and one in sample 1
  NSAMP: 2;     -- samples in the run
  QD: 2;        -- row heads queued per slot
  SPACE: 2;     -- enabled cycles between pieces into one accumulator
  DRAIN: 2;     -- enabled cycles from a mean piece to a weighted-sum admission
  NSEQ: 16;     -- row numbers are compared modulo this
  HALF: 8;
  MAXROWS: 2;   -- rows per bag

type
  ent_t: 0..NENT-1;
  slot_t: 0..NSLOT-1;
  acc_t: 0..NACC-1;
  bag_t: 0..NBAGS-1;
  bagn_t: 0..NBAGS;
  samp_t: 0..NSAMP;
  seq_t: 0..NSEQ-1;
  rows_t: 0..MAXROWS;
  chunks_t: 1..NACC;
  piece_t: 0..NACC-1;
  q_t: 0..QD-1;
  qn_t: 0..QD;
  credit_t: 0..NENT;
  space_t: 0..SPACE-1;
  drain_t: 0..DRAIN;
  mode_t: enum { M_MEAN, M_WSUM };

  bagp_r: record
    rows: rows_t;
    chunks: chunks_t;
    mode: mode_t;
    first: seq_t;        -- ghost, row number of the first row
  end;

  -- Row head queued for release
  qrow_r: record
    valid: boolean;
    ent: ent_t;
    seq: seq_t;          -- ghost, row number
    arrived: boolean;
    last: boolean;
  end;

  slot_r: record
    valid: boolean;
    admitted: boolean;
    bag: bag_t;
    fetch_row: seq_t;
    fetch_left: rows_t;
    alloc_ok: boolean;
    piece: piece_t;
    q: array [q_t] of qrow_r;
    qrd: q_t;
    qwr: q_t;
    acc: array [piece_t] of acc_t;
    next_row: seq_t;     -- ghost, row number of the next row to release
  end;

  -- Fetch pipeline register
  fetch_r: record
    valid: boolean;
    slot: slot_t;
    ent: ent_t;
    seq: seq_t;
    arrived: boolean;
    last: boolean;
  end;

var
  -- Index fetch and issuer
  bagp: array [bag_t] of bagp_r;
  tok_sent: bagn_t;        -- bag tokens accepted
  tok_offer: boolean;      -- token of bag tok_sent is valid
  row_bag: bagn_t;         -- bag of the next row request
  row_in_bag: rows_t;
  entry_credit: credit_t;
  free_msg: boolean;       -- entry free message this cycle

  -- Memory
  ent_live: array [ent_t] of boolean;     -- ghost, allocated and not freed
  ent_seq: array [ent_t] of seq_t;        -- ghost

  -- Pooling unit and scratchpad
  acc_owner: array [acc_t] of bagn_t;     -- ghost, NBAGS when idle
  bag_released: array [bag_t] of boolean; -- every piece released
  bag_written: array [bag_t] of boolean;  -- vector written
  granted: samp_t;
  written: samp_t;

  -- Reorder buffer
  bagq_valid: boolean;
  bagq_bag: bag_t;
  slots: array [slot_t] of slot_r;
  ins_ptr: slot_t;
  adm_ptr: slot_t;
  row_sum: seq_t;
  alloc_row: seq_t;
  acc_busy: array [acc_t] of boolean;
  acc_done: array [acc_t] of boolean;     -- freed by the last piece of its bag
  acc_mode: array [acc_t] of mode_t;
  space: array [acc_t] of space_t;
  drain: drain_t;
  closed: array [samp_t] of boolean;      -- last bag of the sample inserted
  fp: fetch_r;
  ent_done: array [ent_t] of boolean;
  ent_released: array [ent_t] of boolean;
  ev: array [ent_t] of boolean;           -- registered completion events
  tail: ent_t;
  rr: slot_t;
  frr: slot_t;
  next_admit: bagn_t;                     -- ghost, admissions so far
  finished: boolean;                      -- ghost, toggles once every bag is written

function inc_seq(s: seq_t; n: 0..NSEQ): seq_t;
begin
  return (s + n) % NSEQ;
end;

function ahead(a: seq_t; b: seq_t): seq_t;
begin
  return (a + NSEQ - b) % NSEQ;
end;

function nslot(s: slot_t): slot_t;
begin
  return (s + 1) % NSLOT;
end;

function live_count(): credit_t;
var n: credit_t;
begin
  n := 0;
  for e: ent_t do
    if ent_live[e] then n := n + 1; endif;
  endfor;
  return n;
end;

function bag_last(b: bag_t): boolean;
begin
  return b != 0;
end;

function bag_sample(b: bag_t): samp_t;
begin
  return b / 2;
end;

-- Every bag of the sample of b but b itself has been written
function others_written(b: bag_t): boolean;
begin
  for c: bag_t do
    if c != b & bag_sample(c) = bag_sample(b) & !bag_written[c] then return false; endif;
  endfor;
  return true;
end;

-- The slot holds the last unfinished bag of a sample whose bags are all inserted
function slot_final(s: slot_t): boolean;
var b: bag_t;
begin
  b := slots[s].bag;
  if !closed[bag_sample(b)] then return false; endif;
  for t: slot_t do
    if t != s & slots[t].valid & bag_sample(slots[t].bag) = bag_sample(b) then return false; endif;
  endfor;
  return true;
end;

-- The head piece of the slot completes its bag
function slot_last_piece(s: slot_t): boolean;
var b: bag_t;
begin
  b := slots[s].bag;
  if slots[s].piece != bagp[b].chunks - 1 then return false; endif;
  if bagp[b].rows = 0 then return true; endif;
  if !slots[s].q[slots[s].qrd].valid then return false; endif;
  return slots[s].q[slots[s].qrd].last;
end;

function queued(s: slot_t): qn_t;
var n: qn_t;
begin
  n := 0;
  for k: q_t do
    if slots[s].q[k].valid then n := n + 1; endif;
  endfor;
  if fp.valid & fp.slot = s then n := n + 1; endif;
  return n;
end;

-- Release request of a slot
function rel_ready(s: slot_t; en: boolean): boolean;
var b: bag_t; h: q_t;
begin
  if !en | !slots[s].valid | !slots[s].admitted then return false; endif;
  b := slots[s].bag;
  if slot_last_piece(s) & slot_final(s) & written < bag_sample(b) then return false; endif;
  if bagp[b].rows = 0 then return true; endif;
  h := slots[s].qrd;
  return slots[s].q[h].valid & slots[s].q[h].arrived &
         space[slots[s].acc[slots[s].piece]] = 0;
end;

-- The first two bags share the multiplier one way and the third the
-- other way, so it waits for both
ruleset r0: rows_t; c0: chunks_t; r1: rows_t; c1: chunks_t; r2: rows_t; c2: chunks_t do
startstate "bag parameters"
begin
  bagp[0].rows := r0; bagp[0].chunks := c0; bagp[0].mode := M_MEAN; bagp[0].first := 0;
  bagp[1].rows := r1; bagp[1].chunks := c1; bagp[1].mode := M_MEAN; bagp[1].first := r0;
  bagp[2].rows := r2; bagp[2].chunks := c2; bagp[2].mode := M_WSUM; bagp[2].first := r0 + r1;
  tok_sent := 0;
  tok_offer := false;
  row_bag := 0;
  row_in_bag := 0;
  while row_bag < NBAGS & bagp[row_bag].rows = 0 do
    row_bag := row_bag + 1;
  endwhile;
  entry_credit := NENT;
  free_msg := false;
  for e: ent_t do
    ent_live[e] := false;
    undefine ent_seq[e];
    ent_done[e] := false;
    ent_released[e] := false;
    ev[e] := false;
  endfor;
  for a: acc_t do
    acc_owner[a] := NBAGS;
    acc_done[a] := false;
    acc_busy[a] := false;
    undefine acc_mode[a];
    space[a] := 0;
  endfor;
  drain := 0;
  for m: samp_t do
    closed[m] := false;
  endfor;
  for b: bag_t do
    bag_released[b] := false;
    bag_written[b] := false;
  endfor;
  granted := 0;
  written := 0;
  bagq_valid := false;
  undefine bagq_bag;
  for s: slot_t do
    undefine slots[s];
    slots[s].valid := false;
    slots[s].admitted := false;
  endfor;
  ins_ptr := 0;
  adm_ptr := 0;
  row_sum := 0;
  alloc_row := 0;
  undefine fp;
  fp.valid := false;
  tail := 0;
  rr := 0;
  frr := 0;
  next_admit := 0;
  finished := false;
end;
endruleset;

-- One clock edge. The parameters are the inputs of the cycle: the
-- pooling enable, a row allocation (none, a row, a poisoned row), a
-- row completion, a bag token offered, a slot granted and a bag written
-- by the pooling unit.
ruleset en: boolean; alloc: 0..2; done: 0..NENT; tok: boolean; grant: boolean; wb: bagn_t do
  rule "clock"
    (alloc = 0 | (entry_credit > 0 & row_bag < NBAGS &
                  (row_in_bag + 1 < bagp[row_bag].rows | row_bag < tok_sent))) &
    (done = NENT | (ent_live[done] & !ent_done[done])) &
    (!tok | (!tok_offer & tok_sent < NBAGS)) &
    (!grant | (granted < NSAMP & granted < written + 2)) &
    (wb = NBAGS | (bag_released[wb] & !bag_written[wb] & bag_sample(wb) < granted &
                   (!others_written(wb) | written = bag_sample(wb))))
  ==>
  var
    rel_go: boolean; rel_s: slot_t; rel_b: bag_t; rel_h: q_t; rel_lastp: boolean;
    rel_final: boolean;
    rel_acc: acc_t; rel_ent: ent_t;
    adm_go: boolean; adm_b: bag_t; idle: 0..NACC; k: 0..NACC; mode_ok: boolean;
    fetch_go: boolean; fetch_s: slot_t; fent: ent_t;
    ok0: array [slot_t] of boolean; ok1: array [slot_t] of boolean;
    tail_go: boolean;
    ins_go: boolean;
    old_fp: fetch_r;
    old_ev: array [ent_t] of boolean;
    old_done: array [ent_t] of boolean;
    old_bagq: boolean;
    old_acc_done: array [acc_t] of boolean;
    s: slot_t;
    e: ent_t;
  begin
    if tok then tok_offer := true; endif;
    old_fp := fp;
    old_ev := ev;
    old_done := ent_done;
    old_bagq := bagq_valid;
    old_acc_done := acc_done;
    for a: acc_t do
      acc_done[a] := false;
    endfor;

    -- Release selection, round robin
    rel_go := false;
    s := rr;
    for n: slot_t do
      if !rel_go & rel_ready(s, en) then
        rel_go := true;
        rel_s := s;
      endif;
      s := nslot(s);
    endfor;
    rel_final := rel_go & slot_last_piece(rel_s) & slot_final(rel_s);

    -- Admission of the oldest waiting bag
    adm_go := false;
    if slots[adm_ptr].valid & !slots[adm_ptr].admitted then
      adm_b := slots[adm_ptr].bag;
      idle := 0;
      for a: acc_t do
        if !acc_busy[a] | old_acc_done[a] then idle := idle + 1; endif;
      endfor;
      mode_ok := bagp[adm_b].mode != M_WSUM | drain = 0;
      for a: acc_t do
        if acc_busy[a] & !old_acc_done[a] & acc_mode[a] != bagp[adm_b].mode then
          mode_ok := false;
        endif;
      endfor;
      adm_go := bag_sample(adm_b) < granted & mode_ok &
                (bagp[adm_b].rows = 0 | idle >= bagp[adm_b].chunks);
    endif;

    -- Fetch selection, round robin
    fetch_go := false;
    s := frr;
    for n: slot_t do
      if !fetch_go & slots[s].valid & bagp[slots[s].bag].rows > 0 & slots[s].alloc_ok &
         slots[s].fetch_left > 0 & queued(s) < QD then
        fetch_go := true;
        fetch_s := s;
      endif;
      s := nslot(s);
    endfor;
    for t: slot_t do
      if slots[t].valid then
        ok0[t] := ahead(alloc_row, slots[t].fetch_row) != 0 &
                  ahead(alloc_row, slots[t].fetch_row) < HALF;
        ok1[t] := ahead(alloc_row, slots[t].fetch_row) > 1 &
                  ahead(alloc_row, slots[t].fetch_row) < HALF;
      else
        ok0[t] := false;
        ok1[t] := false;
      endif;
    endfor;

    tail_go := ent_released[tail];
    ins_go := bagq_valid & !slots[ins_ptr].valid;

    -- Snoop completions, except in the row head written this cycle
    for t: slot_t do
      for q: q_t do
        if slots[t].valid & slots[t].q[q].valid & old_ev[slots[t].q[q].ent] &
           !(old_fp.valid & old_fp.slot = t & slots[t].qwr = q) then
          slots[t].q[q].arrived := true;
        endif;
      endfor;
    endfor;

    -- Queue the fetched row head
    if old_fp.valid then
      s := old_fp.slot;
      slots[s].q[slots[s].qwr].valid := true;
      slots[s].q[slots[s].qwr].ent := old_fp.ent;
      slots[s].q[slots[s].qwr].seq := old_fp.seq;
      slots[s].q[slots[s].qwr].arrived := old_fp.arrived | old_ev[old_fp.ent];
      slots[s].q[slots[s].qwr].last := old_fp.last;
      slots[s].qwr := (slots[s].qwr + 1) % QD;
    endif;

    -- Release one piece
    if rel_go then
      rel_b := slots[rel_s].bag;
      rr := nslot(rel_s);
      assert !rel_final | written >= bag_sample(rel_b) "sample completed before the earlier one was written";
      assert bagp[rel_b].rows = 0 | bagp[rel_b].mode != M_WSUM | drain = 0
             "weighted piece while the multiplier drains";
      if bagp[rel_b].rows > 0 & bagp[rel_b].mode = M_MEAN then
        drain := DRAIN;
      elsif en & drain > 0 then
        drain := drain - 1;
      endif;
      if bagp[rel_b].rows = 0 then
        rel_lastp := slots[rel_s].piece = bagp[rel_b].chunks - 1;
        if rel_lastp then
          slots[rel_s].valid := false;
          slots[rel_s].admitted := false;
          bag_released[rel_b] := true;
          slots[rel_s].piece := 0;
        else
          slots[rel_s].piece := slots[rel_s].piece + 1;
        endif;
      else
        rel_h := slots[rel_s].qrd;
        rel_ent := slots[rel_s].q[rel_h].ent;
        rel_acc := slots[rel_s].acc[slots[rel_s].piece];
        assert old_done[rel_ent] & ent_live[rel_ent] "row released before it arrived";
        assert ent_seq[rel_ent] = slots[rel_s].q[rel_h].seq &
               slots[rel_s].q[rel_h].seq = slots[rel_s].next_row "row released out of order";
        assert !ent_released[rel_ent] "row released twice";
        assert acc_owner[rel_acc] = rel_b "piece into another bag's accumulator";
        space[rel_acc] := SPACE - 1;
        if slots[rel_s].q[rel_h].last then
          acc_done[rel_acc] := true;
          acc_owner[rel_acc] := NBAGS;
        endif;
        rel_lastp := slots[rel_s].piece = bagp[rel_b].chunks - 1;
        if rel_lastp then
          slots[rel_s].piece := 0;
          ent_released[rel_ent] := true;
          slots[rel_s].next_row := inc_seq(slots[rel_s].next_row, 1);
          if slots[rel_s].q[rel_h].last then
            slots[rel_s].valid := false;
            slots[rel_s].admitted := false;
            bag_released[rel_b] := true;
          endif;
          undefine slots[rel_s].q[rel_h];
          slots[rel_s].q[rel_h].valid := false;
          slots[rel_s].qrd := (rel_h + 1) % QD;
        else
          slots[rel_s].piece := slots[rel_s].piece + 1;
        endif;
      endif;
    endif;

    if !rel_go & en & drain > 0 then
      drain := drain - 1;
    endif;

    -- Count down the spacing in enabled cycles
    for a: acc_t do
      if en & space[a] > 0 & !(rel_go & bagp[rel_b].rows > 0 & a = rel_acc) then
        space[a] := space[a] - 1;
      endif;
    endfor;

    -- Accumulators freed in the last cycle are idle from now on
    for a: acc_t do
      if old_acc_done[a] then
        acc_busy[a] := false;
        undefine acc_mode[a];
      endif;
    endfor;

    -- Admit
    if adm_go then
      assert adm_b = next_admit "bag admitted out of order";
      next_admit := next_admit + 1;
      slots[adm_ptr].admitted := true;
      if bagp[adm_b].rows > 0 then
        k := 0;
        for a: acc_t do
          if !acc_busy[a] & k < bagp[adm_b].chunks then
            assert acc_owner[a] = NBAGS "accumulator given twice";
            slots[adm_ptr].acc[k] := a;
            acc_busy[a] := true;
            acc_mode[a] := bagp[adm_b].mode;
            acc_owner[a] := adm_b;
            k := k + 1;
          endif;
        endfor;
      endif;
      adm_ptr := nslot(adm_ptr);
    endif;

    -- Fetch a row head
    if fetch_go then
      frr := nslot(fetch_s);
      fent := slots[fetch_s].fetch_row % NENT;
      assert ent_live[fent] & ent_seq[fent] = slots[fetch_s].fetch_row "fetch of an unallocated row";
      fp.valid := true;
      fp.slot := fetch_s;
      fp.ent := fent;
      fp.seq := slots[fetch_s].fetch_row;
      fp.arrived := old_done[fent] | old_ev[fent];
      fp.last := slots[fetch_s].fetch_left = 1;
      slots[fetch_s].fetch_row := inc_seq(slots[fetch_s].fetch_row, 1);
      slots[fetch_s].fetch_left := slots[fetch_s].fetch_left - 1;
    else
      undefine fp;
      fp.valid := false;
    endif;
    for t: slot_t do
      if slots[t].valid then
        if fetch_go & fetch_s = t then
          slots[t].alloc_ok := ok1[t];
        else
          slots[t].alloc_ok := ok0[t];
        endif;
      endif;
    endfor;

    -- Insert the next bag
    if ins_go then
      slots[ins_ptr].valid := true;
      slots[ins_ptr].admitted := false;
      slots[ins_ptr].bag := bagq_bag;
      closed[bag_sample(bagq_bag)] := bag_last(bagq_bag);
      slots[ins_ptr].fetch_row := row_sum;
      slots[ins_ptr].next_row := row_sum;
      assert row_sum = bagp[bagq_bag].first "bag first row wrong";
      slots[ins_ptr].fetch_left := bagp[bagq_bag].rows;
      slots[ins_ptr].alloc_ok := false;
      slots[ins_ptr].piece := 0;
      for q: q_t do
        undefine slots[ins_ptr].q[q];
        slots[ins_ptr].q[q].valid := false;
      endfor;
      slots[ins_ptr].qrd := 0;
      slots[ins_ptr].qwr := 0;
      row_sum := inc_seq(row_sum, bagp[bagq_bag].rows);
      ins_ptr := nslot(ins_ptr);
      bagq_valid := false;
      undefine bagq_bag;
    endif;

    -- Accept a bag token
    if tok_offer & !old_bagq then
      bagq_valid := true;
      bagq_bag := tok_sent;
      tok_sent := tok_sent + 1;
      tok_offer := false;
    endif;

    -- Completions update the flags, events follow a cycle later
    for f: ent_t do
      ev[f] := (done = f);
      if done = f then
        ent_done[f] := true;
      endif;
    endfor;

    -- Allocation
    if alloc > 0 then
      e := alloc_row % NENT;
      assert !ent_live[e] "allocation of a live entry";
      ent_live[e] := true;
      ent_seq[e] := alloc_row;
      ent_done[e] := (alloc = 2);
      ent_released[e] := false;
      alloc_row := inc_seq(alloc_row, 1);
      entry_credit := entry_credit - 1;
      row_in_bag := row_in_bag + 1;
      if row_in_bag = bagp[row_bag].rows then
        row_bag := row_bag + 1;
        row_in_bag := 0;
      endif;
    endif;

    -- Bags without rows make no requests
    while row_bag < NBAGS & bagp[row_bag].rows = 0 do
      row_bag := row_bag + 1;
    endwhile;

    -- Reclaim in allocation order
    if free_msg then
      entry_credit := entry_credit + 1;
    endif;
    free_msg := tail_go;
    if tail_go then
      ent_released[tail] := false;
      ent_live[tail] := false;
      undefine ent_seq[tail];
      tail := (tail + 1) % NENT;
    endif;

    -- Pooling unit writes a bag
    if wb != NBAGS then
      bag_written[wb] := true;
      while written < NSAMP & bag_written[2 * written] &
            (2 * written + 1 >= NBAGS | bag_written[2 * written + 1]) do
        written := written + 1;
      endwhile;
    endif;

    -- Scratchpad grants a slot
    if grant then
      granted := granted + 1;
    endif;
  end;
endruleset;

invariant "entries conserved"
  entry_credit + live_count() + (free_msg ? 1 : 0) = NENT;

invariant "one accumulator owner"
  forall a: acc_t do acc_busy[a] | acc_owner[a] = NBAGS endforall;

-- A run that has written every bag may idle. Any other state from which
-- no input changes anything is reported as a deadlock.
rule "run complete"
  forall b: bag_t do bag_written[b] endforall
==>
begin
  finished := !finished;
end;
