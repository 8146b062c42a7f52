-- Gradient unit lookup, read-add-write and flush pipeline

const
  NROWS: 4;       -- destination rows, rows 0 to 2 in set 0 and row 3 in set 1
  NSETS: 2;
  NWAYS: 2;
  NWORDS: 3;      -- accumulator words a half
  NCON: 5;        -- contributions in the job
  NLAND: 2;       -- destination rows in the flush landing buffer
  NWR: 2;         -- row writes from hand-over to B response
  ACC_RD_LAT: 3;  -- decoded accumulator read, loop and flush alike
  ADD_STAGES: 4;
  LOOP: 7;        -- ACC_RD_LAT + ADD_STAGES, cycles from a word's read to its write
  FLUSH: 7;       -- ACC_RD_LAT + ADD_STAGES, cycles from a flush read to the hand-over

type
  row_t: 0..NROWS-1;
  set_t: 0..NSETS-1;
  way_t: 0..NWAYS-1;
  word_t: 0..NWORDS-1;
  fill_t: 0..NWORDS;
  half_t: 0..1;
  con_t: 0..NCON-1;
  conn_t: 0..NCON;        -- NCON: none
  grp_t: 0..NCON-1;
  grpn_t: 0..NCON;        -- NCON: none
  rw_t: 1..2;             -- accumulator words of a row
  step_t: 0..1;
  loop_t: 0..LOOP-1;
  flush_t: 0..FLUSH-1;
  land_t: 0..NLAND-1;
  landn_t: 0..NLAND;
  wr_t: 0..NWR-1;
  wrn_t: 0..NWR;
  ent_t: 0..NWORDS-1;
  entn_t: 0..NWORDS;
  act_t: enum { A_NONE, A_HIT, A_NEW };

  tag_r: record
    row: row_t;
    word: word_t;
  end;

  -- Tag-read stage
  req_r: record
    valid: boolean;
    con: con_t;
    row: row_t;
  end;

  -- Compare stage, with the tags read a cycle earlier
  cmp_r: record
    valid: boolean;
    con: con_t;
    row: row_t;
    half: half_t;
    ram: array [way_t] of tag_r;
    act: act_t;
    word: word_t;         -- first word of the entry
    step: step_t;         -- word of the row issued next
  end;

  -- Last allocation, forwarded to the compare
  fwd_r: record
    valid: boolean;
    half: half_t;
    set: set_t;
    way: way_t;
    tag: tag_r;
  end;

  -- Accumulator operation in the read-add-write loop
  op_r: record
    valid: boolean;
    half: half_t;
    word: word_t;
    con: con_t;
  end;

  close_r: record
    valid: boolean;
    half: half_t;
    entries: entn_t;
    last: boolean;
    group: grp_t;         -- ghost
  end;

  flush_r: record
    active: boolean;
    half: half_t;
    entries: entn_t;
    last: boolean;
    group: grp_t;         -- ghost
    list: entn_t;         -- next entry to read from the list
    proc: entn_t;         -- next entry to add
    step: step_t;
    handed: entn_t;       -- entries handed to the output writer
  end;

  rdq_r: record
    valid: boolean;
    idx: ent_t;
    row: row_t;
  end;

  land_r: record
    valid: boolean;
    idx: ent_t;
    row: row_t;
    landed: boolean;
    value: grpn_t;        -- ghost, last group applied to the row when read
  end;

  fop_r: record
    valid: boolean;
    idx: ent_t;
    first: boolean;
    last: boolean;
  end;

  wr_r: record
    valid: boolean;
    row: row_t;
    group: grp_t;         -- ghost
    value: grpn_t;        -- ghost, value the row read returned
    bdone: boolean;
  end;

var
  words: rw_t;            -- accumulator words of a row in this job

  -- Index fetch and reference order rule (ghost)
  issued: conn_t;
  ended: boolean;
  con_row: array [con_t] of row_t;
  con_group: array [con_t] of grp_t;
  ref_group: grp_t;
  ref_held: array [row_t] of boolean;
  ref_ways: array [set_t] of 0..NWAYS;
  ref_fill: fill_t;

  -- Lookup stage
  tq: req_r;
  cq: cmp_r;
  fwd: fwd_r;
  tags: array [half_t] of array [set_t] of array [way_t] of tag_r;
  valid: array [half_t] of array [set_t] of array [way_t] of boolean;
  alist: array [half_t] of array [ent_t] of row_t;
  chalf: half_t;
  cgroup: grp_t;          -- ghost
  fill: fill_t;
  nent: entn_t;
  closing: close_r;
  collect_done: boolean;

  -- Accumulator, each word holding its last contribution (ghost)
  acc: array [half_t] of array [word_t] of conn_t;
  loop: array [loop_t] of op_r;

  -- Flush engine
  half_free: array [half_t] of boolean;
  fq: array [0..1] of close_r;
  fq_n: 0..2;
  fl: flush_r;
  rdq: rdq_r;
  land: array [land_t] of land_r;
  fpipe: array [flush_t] of fop_r;
  wt: array [wr_t] of wr_r;
  wt_head: wr_t;
  wt_n: wrn_t;
  flushed: grpn_t;        -- ghost, groups flushed
  end_sent: boolean;

  -- Memory and completion
  mem: array [row_t] of grpn_t;   -- ghost, last group applied to the row
  done: boolean;
  finished: boolean;

function set_of(r: row_t): set_t;
begin
  if r = 3 then return 1; else return 0; endif;
end;

-- Next contribution to row r in group g after contribution a
function next_con(r: row_t; g: grp_t; a: conn_t): conn_t;
begin
  for k: con_t do
    if k < issued & (a = NCON | k > a) & con_row[k] = r & con_group[k] = g then
      return k;
    endif;
  endfor;
  return NCON;
end;

function in_group(r: row_t; g: grp_t): boolean;
begin
  return next_con(r, g, NCON) != NCON;
end;

-- Entries of group g and the row of its entry i, in allocation order
function group_entries(g: grp_t): entn_t;
var n: entn_t;
begin
  n := 0;
  for k: con_t do
    if k < issued & con_group[k] = g & next_con(con_row[k], g, NCON) = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function entry_row(g: grp_t; i: ent_t): row_t;
var n: entn_t;
begin
  n := 0;
  for k: con_t do
    if k < issued & con_group[k] = g & next_con(con_row[k], g, NCON) = k then
      if n = i then return con_row[k]; endif;
      n := n + 1;
    endif;
  endfor;
  error "entry beyond the group";
end;

-- Last group before g that holds row r
function prev_group(r: row_t; g: grpn_t): grpn_t;
var p: grpn_t;
begin
  p := NCON;
  for h: grp_t do
    if h < g & in_group(r, h) then p := h; endif;
  endfor;
  return p;
end;

function busy(h: half_t; w: word_t): boolean;
begin
  for j: loop_t do
    if loop[j].valid & loop[j].half = h & loop[j].word = w then return true; endif;
  endfor;
  return false;
end;

function loop_holds(h: half_t): boolean;
begin
  for j: loop_t do
    if loop[j].valid & loop[j].half = h then return true; endif;
  endfor;
  return false;
end;

-- Rows added but not yet handed over
function rows_in_flush(): 0..FLUSH;
var n: 0..FLUSH;
begin
  n := 0;
  for j: flush_t do
    if fpipe[j].valid & fpipe[j].first then n := n + 1; endif;
  endfor;
  return n;
end;

function held(r: row_t): boolean;
begin
  for e: wr_t do
    if wt[e].valid & wt[e].row = r then return true; endif;
  endfor;
  return false;
end;

-- Apply the order rule to a new contribution
procedure ref_take(k: con_t; r: row_t);
begin
  con_row[k] := r;
  if !ref_held[r] then
    if ref_ways[set_of(r)] = NWAYS | ref_fill + words > NWORDS then
      ref_group := ref_group + 1;
      for x: row_t do ref_held[x] := false; endfor;
      for s: set_t do ref_ways[s] := 0; endfor;
      ref_fill := 0;
    endif;
    ref_held[r] := true;
    ref_ways[set_of(r)] := ref_ways[set_of(r)] + 1;
    ref_fill := ref_fill + words;
  endif;
  con_group[k] := ref_group;
end;

ruleset w: rw_t do
startstate "row size"
begin
  words := w;
  issued := 0;
  ended := false;
  for k: con_t do
    undefine con_row[k];
    undefine con_group[k];
  endfor;
  ref_group := 0;
  for r: row_t do ref_held[r] := false; endfor;
  for s: set_t do ref_ways[s] := 0; endfor;
  ref_fill := 0;

  undefine tq;
  tq.valid := false;
  undefine cq;
  cq.valid := false;
  undefine fwd;
  fwd.valid := false;
  for h: half_t do
    for s: set_t do
      for v: way_t do
        tags[h][s][v].row := 0;
        tags[h][s][v].word := 0;
        valid[h][s][v] := false;
      endfor;
    endfor;
    for e: ent_t do undefine alist[h][e]; endfor;
    for d: word_t do acc[h][d] := NCON; endfor;
    half_free[h] := true;
  endfor;
  chalf := 0;
  cgroup := 0;
  fill := 0;
  nent := 0;
  undefine closing;
  closing.valid := false;
  collect_done := false;
  for j: loop_t do
    undefine loop[j];
    loop[j].valid := false;
  endfor;

  for q: 0..1 do
    undefine fq[q];
    fq[q].valid := false;
  endfor;
  fq_n := 0;
  undefine fl;
  fl.active := false;
  undefine rdq;
  rdq.valid := false;
  for l: land_t do
    undefine land[l];
    land[l].valid := false;
  endfor;
  for j: flush_t do
    undefine fpipe[j];
    fpipe[j].valid := false;
  endfor;
  for e: wr_t do
    undefine wt[e];
    wt[e].valid := false;
  endfor;
  wt_head := 0;
  wt_n := 0;
  flushed := 0;
  end_sent := false;

  for r: row_t do mem[r] := NCON; endfor;
  done := false;
  finished := false;
end;
endruleset;

-- One clock edge. The inputs of the cycle are a row request (a row, none,
-- or the end of the job's last bag), the R data of one landing slot and
-- the B response of one pending row write.
ruleset inp: 0..NROWS+1; rret: 0..NLAND; bret: 0..NWR do
  rule "clock"
    !done &
    (inp < NROWS -> issued < NCON & !ended) &
    (inp = NROWS + 1 -> !ended) &
    (rret != NLAND -> land[rret].valid & !land[rret].landed) &
    (bret != NWR -> wt[bret].valid & !wt[bret].bdone)
  ==>
  var
    closing0: close_r;
    free0: array [half_t] of boolean;
    fl_active0: boolean;
    rd: array [way_t] of tag_r;
    s: set_t;
    hit: boolean;
    hit_word: word_t;
    free_way: 0..NWAYS;
    room: boolean;
    swapped: boolean;
    fwd_written: boolean;
    new_half: half_t;
    cq_free: boolean;
    stall: boolean;
    op: op_r;
    wd: word_t;
    v: conn_t;
    slot: land_t;
    fop: fop_r;
    wr_slot: wr_t;
  begin
    closing0 := closing;
    free0 := half_free;
    fl_active0 := fl.active;
    undefine op;
    op.valid := false;

    -- Read the set of the request in the tag-read stage
    if tq.valid then
      for w: way_t do
        rd[w] := tags[chalf][set_of(tq.row)][w];
      endfor;
    endif;

    -- Compare, allocate or close
    swapped := false;
    cq_free := !cq.valid;
    fwd_written := false;
    if cq.valid then
      s := set_of(cq.row);
      if cq.act = A_NONE then
        hit := false;
        for w: way_t do
          if fwd.valid & fwd.half = cq.half & fwd.set = s & fwd.way = w then
            cover "forwarded tag replaces a stale row" cq.ram[w].row = cq.row & fwd.tag.row != cq.row;
            cover "hit on a forwarded tag" fwd.tag.row = cq.row;
            cq.ram[w] := fwd.tag;
          endif;
          if valid[cq.half][s][w] & cq.ram[w].row = cq.row then
            assert !hit "two ways hold one row";
            hit := true;
            hit_word := cq.ram[w].word;
          endif;
        endfor;
        if hit then
          cq.act := A_HIT;
          cq.word := hit_word;
          undefine cq.ram;
        else
          free_way := NWAYS;
          for w: way_t do
            if free_way = NWAYS & !valid[cq.half][s][w] then free_way := w; endif;
          endfor;
          room := free_way != NWAYS & fill + words <= NWORDS;
          new_half := 1 - chalf;

          -- A half whose close is still waiting for the loop shows the
          -- half_free of its previous flush, so it is not taken back.
          cover "close waits for its half to be flushed" !room & !free0[new_half];
          cover "close waits for the close of the other half"
            !room & free0[new_half] & closing0.valid & closing0.half = new_half;
          if !room & free0[new_half] & !(closing0.valid & closing0.half = new_half) then
            assert !closing.valid "second close pending";
            assert nent = group_entries(cgroup) "group closed with the wrong entries";
            closing.valid := true;
            closing.half := chalf;
            closing.entries := nent;
            closing.last := false;
            closing.group := cgroup;
            chalf := new_half;
            cgroup := cgroup + 1;
            for x: set_t do
              for w: way_t do valid[new_half][x][w] := false; endfor;
            endfor;
            for e: ent_t do undefine alist[new_half][e]; endfor;
            for d: word_t do acc[new_half][d] := NCON; endfor;
            fill := 0;
            nent := 0;
            free_way := 0;
            room := true;
            swapped := true;
            cq.half := new_half;
          endif;
          if room then
            valid[cq.half][s][free_way] := true;
            tags[cq.half][s][free_way].row := cq.row;
            tags[cq.half][s][free_way].word := fill;
            alist[cq.half][nent] := cq.row;
            fwd_written := true;
            fwd.valid := true;
            fwd.half := cq.half;
            fwd.set := s;
            fwd.way := free_way;
            fwd.tag.row := cq.row;
            fwd.tag.word := fill;
            cq.act := A_NEW;
            cq.word := fill;
            undefine cq.ram;
            fill := fill + words;
            nent := nent + 1;
          endif;
        endif;
      endif;

      -- Issue one word to the loop
      stall := cq.act = A_NONE;
      if cq.act != A_NONE then
        wd := cq.word + cq.step;
        assert cq.half = chalf & con_group[cq.con] = cgroup & con_row[cq.con] = cq.row
          "contribution in the wrong group";
        if cq.act = A_HIT then
          if busy(cq.half, wd) then
            cover "hit waits for the loop" true;
            cover "hit waits for a new entry's write" acc[cq.half][wd] = NCON;
            stall := true;
          else
            v := acc[cq.half][wd];
            assert v != NCON "read of a word not yet written";
            assert con_row[v] = cq.row & con_group[v] = cgroup "read of another entry's word";
            assert next_con(cq.row, cgroup, v) = cq.con "contribution lost or added out of order";
          endif;
        else
          assert next_con(cq.row, cgroup, NCON) = cq.con "new entry for a row the group holds";
        endif;
        if !stall then
          op.valid := true;
          op.half := cq.half;
          op.word := wd;
          op.con := cq.con;
          if cq.step + 1 = words then
            undefine cq;
            cq.valid := false;
            cq_free := true;
          else
            cq.step := cq.step + 1;
          endif;
        endif;
      endif;
    endif;

    -- Move the tag-read stage on, or replay it after a close
    cover "request replayed after a close" tq.valid & swapped;
    cover "hit on the closed group replayed" tq.valid & swapped & in_group(tq.row, cgroup - 1);
    if tq.valid & cq_free & !swapped then
      cq.valid := true;
      cq.con := tq.con;
      cq.row := tq.row;
      cq.half := chalf;
      cq.ram := rd;
      cq.act := A_NONE;
      undefine cq.word;
      cq.step := 0;
      undefine tq;
      tq.valid := false;
    endif;

    -- Take a row request
    if inp < NROWS & !tq.valid then
      tq.valid := true;
      tq.con := issued;
      tq.row := inp;
      ref_take(issued, inp);
      issued := issued + 1;
    endif;
    if inp = NROWS + 1 then
      ended := true;
    endif;

    -- Close the last group at the job's end
    if ended & !tq.valid & !cq.valid & !collect_done & !closing.valid then
      assert issued = 0 | nent = group_entries(cgroup) "last group with the wrong entries";
      closing.valid := true;
      closing.half := chalf;
      closing.entries := nent;
      closing.last := true;
      closing.group := cgroup;
      collect_done := true;
    endif;

    -- Flush: issue the destination row read unless a write of it awaits B
    if rdq.valid then
      slot := rdq.idx % NLAND;
      cover "row read held for a B response" !land[slot].valid & held(rdq.row);
      if !land[slot].valid & !held(rdq.row) then
        land[slot].valid := true;
        land[slot].idx := rdq.idx;
        land[slot].row := rdq.row;
        land[slot].landed := false;
        land[slot].value := mem[rdq.row];
        undefine rdq;
        rdq.valid := false;
      endif;
    endif;

    -- Flush: read the accumulator words of the next landed row
    undefine fop;
    fop.valid := false;
    if fl.active & fl.proc < fl.entries then
      slot := fl.proc % NLAND;
      if land[slot].valid & land[slot].idx = fl.proc & land[slot].landed &
         (fl.step > 0 | wt_n + rows_in_flush() < NWR) then
        wd := fl.proc * words + fl.step;
        v := acc[fl.half][wd];
        assert v != NCON "flush of a word not written";
        assert con_row[v] = land[slot].row & con_group[v] = fl.group &
               next_con(land[slot].row, fl.group, v) = NCON "flush of an incomplete sum";
        fop.valid := true;
        fop.idx := fl.proc;
        fop.first := fl.step = 0;
        fop.last := fl.step + 1 = words;
        if fl.step + 1 = words then
          fl.step := 0;
          fl.proc := fl.proc + 1;
        else
          fl.step := fl.step + 1;
        endif;
      endif;
    endif;

    -- Flush: hand the row to the output writer
    if fpipe[FLUSH-1].valid then
      slot := fpipe[FLUSH-1].idx % NLAND;
      if fpipe[FLUSH-1].first then
        assert fpipe[FLUSH-1].idx = fl.handed & land[slot].row = entry_row(fl.group, fl.handed)
          "row written out of order";
        assert wt_n < NWR "write table overflow";
        wr_slot := (wt_head + wt_n) % NWR;
        wt[wr_slot].valid := true;
        wt[wr_slot].row := land[slot].row;
        wt[wr_slot].group := fl.group;
        wt[wr_slot].value := land[slot].value;
        wt[wr_slot].bdone := false;
        wt_n := wt_n + 1;
      endif;
      if fpipe[FLUSH-1].last then
        undefine land[slot];
        land[slot].valid := false;
        fl.handed := fl.handed + 1;
        if fl.handed = fl.entries then
          half_free[fl.half] := true;
          flushed := flushed + 1;
          if fl.last then end_sent := true; endif;
          undefine fl;
          fl.active := false;
        endif;
      endif;
    endif;
    for j: flush_t do
      if j = FLUSH - 1 then
        fpipe[0] := fop;
      else
        fpipe[FLUSH - 1 - j] := fpipe[FLUSH - 2 - j];
      endif;
    endfor;

    -- Flush: read the next entry of the list
    if fl.active & fl.list < fl.entries & !rdq.valid then
      rdq.valid := true;
      rdq.idx := fl.list;
      rdq.row := alist[fl.half][fl.list];
      fl.list := fl.list + 1;
    endif;

    -- Flush: start the next closed group
    if !fl_active0 & fq_n > 0 then
      assert fq[0].group = flushed "groups flushed out of order";
      if fq[0].entries = 0 then
        assert fq[0].last "empty group closed";
        end_sent := true;
      else
        fl.active := true;
        fl.half := fq[0].half;
        fl.entries := fq[0].entries;
        fl.last := fq[0].last;
        fl.group := fq[0].group;
        fl.list := 0;
        fl.proc := 0;
        fl.step := 0;
        fl.handed := 0;
      endif;
      fq[0] := fq[1];
      undefine fq[1];
      fq[1].valid := false;
      fq_n := fq_n - 1;
    endif;

    -- Send the close once the loop holds no write into its half
    if closing0.valid & !loop_holds(closing0.half) then
      assert fq_n < 2 "close queue overflow";
      fq[fq_n] := closing0;
      fq_n := fq_n + 1;
      half_free[closing0.half] := false;
      undefine closing;
      closing.valid := false;
    endif;

    -- Memory: R data of one slot
    if rret != NLAND then
      land[rret].landed := true;
    endif;

    -- Output writer: completed rows in order, then one B response
    if wt[wt_head].valid & wt[wt_head].bdone then
      undefine wt[wt_head];
      wt[wt_head].valid := false;
      wt_head := (wt_head + 1) % NWR;
      wt_n := wt_n - 1;
    endif;
    if bret != NWR then
      assert wt[bret].value = prev_group(wt[bret].row, wt[bret].group) &
             mem[wt[bret].row] = wt[bret].value "lost update";
      mem[wt[bret].row] := wt[bret].group;
      wt[bret].bdone := true;
    endif;

    -- Completion entry after every B response
    if end_sent & wt_n = 0 & bret = NWR then
      for r: row_t do
        assert mem[r] = prev_group(r, NCON) "row value wrong at completion";
      endfor;
      assert issued = 0 | flushed = ref_group + 1 "group not flushed";
      cover "job of four groups completes" issued > 0 & ref_group = 3;
      cover "job without contributions completes" issued = 0;
      done := true;
    endif;

    -- Accumulator write of the loop's last stage
    if loop[LOOP-1].valid then
      acc[loop[LOOP-1].half][loop[LOOP-1].word] := loop[LOOP-1].con;
    endif;
    for j: loop_t do
      if j = LOOP - 1 then
        loop[0] := op;
      else
        loop[LOOP - 1 - j] := loop[LOOP - 2 - j];
      endif;
    endfor;

    -- Drop a forwarded allocation that no compare can still need
    if !fwd_written & !(cq.valid & cq.act = A_NONE) then
      undefine fwd;
      fwd.valid := false;
    endif;
  end;
endruleset;

-- A finished job may idle. Any other state from which no input changes
-- anything is reported as a deadlock, which takes the place of a liveness
-- property because the run has no cycle short of completion.
rule "job complete"
  done
==>
begin
  finished := !finished;
end;

invariant "no two valid entries of a half hold one row"
  forall h: half_t do forall x: set_t do forall a: way_t do forall b: way_t do
    a >= b | !valid[h][x][a] | !valid[h][x][b] | tags[h][x][a].row != tags[h][x][b].row
  endforall endforall endforall endforall;

invariant "fill follows the entries"
  fill = nent * words;
