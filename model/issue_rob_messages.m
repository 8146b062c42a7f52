-- Issuer, reorder buffer and AXI read memory messages

const
  NPORTS: 2;    -- read ports
  NIDS: 2;      -- row-burst IDs per port
  NENT: 2;      -- row-table entries
  NBEATS: 2;    -- data-store beats per port
  NSEQ: 3;      -- row numbers are kept modulo one more than the entries
  NTAGS: 1;     -- control-read tags
  NCTL: 2;      -- control bursts outstanding on one tag
  STRAYS: 1;    -- stray beats the memory may send
  NLAND: 2;     -- landing slots of the gradient unit

type
  port_t: 0..NPORTS-1;
  id_t: scalarset(NIDS);
  ent_t: 0..NENT-1;
  seq_t: 0..NSEQ-1;
  tag_t: 0..NTAGS-1;
  nctl_t: 0..NCTL;
  beats_t: 0..NBEATS;
  ids_t: 0..NIDS;
  credit_t: 0..NENT;
  len_t: 1..2;
  bursts_t: 0..2;
  land_t: 0..NLAND-1;
  lbeat_t: 0..1;

  -- Poisoned row, one burst of one or two beats, or two bursts of one
  -- beat on either side of a 4 KB page
  kind_t: enum { K_POISON, K_ONE1, K_ONE2, K_SPLIT };

  -- Burst held by the memory
  mburst_r: record
    live: boolean;
    direct: boolean;     -- ghost, a direct read
    ent: ent_t;          -- ghost, the entry it fills
    seq: seq_t;          -- ghost, the row it belongs to
    slot: land_t;        -- ghost, the landing slot of a direct read
    beat: lbeat_t;       -- ghost, landing beat of the next beat
    left: len_t;         -- beats still to send
  end;

  -- Row or direct read whose bursts wait for the address channel
  pend_r: record
    valid: boolean;
    direct: boolean;
    ent: ent_t;
    seq: seq_t;
    slot: land_t;
    beat: lbeat_t;       -- landing beat of the next burst
    bursts: 1..2;        -- still to issue
    len: len_t;
  end;

  -- Direct read request, gradient unit to issuer
  drd_r: record
    valid: boolean;
    slot: land_t;
    port: port_t;
    kind: kind_t;
  end;

  -- Landing slot of the gradient unit, reserved before its read is asked for
  land_r: record
    live: boolean;
    port: port_t;
    beats: len_t;
    got: array [lbeat_t] of boolean;
  end;

  -- Allocation message
  alloc_r: record
    valid: boolean;
    ent: ent_t;
    port: port_t;
    bursts: bursts_t;
    beats: beats_t;
    seq: seq_t;
  end;

  -- Row-table entry
  ent_r: record
    live: boolean;       -- allocated and not yet freed
    released: boolean;
    bursts: bursts_t;    -- bursts not yet complete
    err: boolean;        -- an error beat was written
    port: port_t;
    beats: beats_t;
    seq: seq_t;          -- ghost
    gerr: boolean;       -- ghost, the memory sent an error beat for it
  end;

  -- ID-table entry. A direct ID names a landing slot in place of an entry.
  idt_r: record
    live: boolean;
    direct: boolean;
    ent: ent_t;
    slot: land_t;
    beat: lbeat_t;
  end;

  -- Entry free message
  free_r: record
    valid: boolean;
    port: port_t;
    beats: beats_t;
  end;

var
  -- Issuer
  entry_credit: credit_t;
  data_credit: array [port_t] of beats_t;
  id_credit: array [port_t] of ids_t;
  id_busy: array [port_t] of array [id_t] of boolean;
  alloc_ptr: ent_t;
  alloc_seq: seq_t;
  pend: array [port_t] of pend_r;
  ctl_out: array [tag_t] of nctl_t;

  -- Messages between the issuer and the reorder buffer
  alloc_msg: alloc_r;
  id_free: array [port_t] of array [id_t] of boolean;
  free_msg: free_r;

  -- Memory
  mem: array [port_t] of array [id_t] of mburst_r;
  mem_ctl: array [tag_t] of nctl_t;
  strays: 0..STRAYS;

  -- Reorder buffer
  ents: array [ent_t] of ent_r;
  idt: array [port_t] of array [id_t] of idt_r;
  ctl_count: array [tag_t] of nctl_t;
  rel_ptr: ent_t;
  rel_seq: seq_t;
  tail: ent_t;

  -- Command processor and gradient unit
  backward: boolean;       -- the job at the barrier is a backward job
  drd: drd_r;
  land: array [land_t] of land_r;
  resets: 0..1;            -- ghost, resets taken
function next_ent(e: ent_t): ent_t;
begin
  if e = NENT - 1 then return 0; else return e + 1; endif;
end;

function next_seq(s: seq_t): seq_t;
begin
  if s = NSEQ - 1 then return 0; else return s + 1; endif;
end;

function live_entries(): credit_t;
var n: credit_t;
begin
  n := 0;
  for e: ent_t do
    if ents[e].live then n := n + 1; endif;
  endfor;
  return n;
end;

function live_beats(p: port_t): 0..NENT*NBEATS;
var n: 0..NENT*NBEATS;
begin
  n := 0;
  for e: ent_t do
    if ents[e].live & ents[e].port = p then n := n + ents[e].beats; endif;
  endfor;
  return n;
end;

function live_bursts(p: port_t; direct: boolean): ids_t;
var n: ids_t;
begin
  n := 0;
  for i: id_t do
    if mem[p][i].live & mem[p][i].direct = direct then n := n + 1; endif;
  endfor;
  return n;
end;

-- A job's completion entry is written hundreds of cycles after its last
-- RLAST, and an entry or ID comes back to the issuer a few cycles after
-- its release, so at the barrier the issuer holds every credit.
function issuer_drained(): boolean;
begin
  if entry_credit != NENT | alloc_msg.valid | free_msg.valid then return false; endif;
  for p: port_t do
    if pend[p].valid | data_credit[p] != NBEATS | id_credit[p] != NIDS then return false; endif;
  endfor;
  return true;
end;

function direct_idle(): boolean;
begin
  if drd.valid then return false; endif;
  for p: port_t do
    if pend[p].valid then return false; endif;
  endfor;
  for s: land_t do
    if land[s].live then return false; endif;
  endfor;
  return true;
end;

function busy_ids(p: port_t): ids_t;
var n: ids_t;
begin
  n := 0;
  for i: id_t do
    if id_busy[p][i] then n := n + 1; endif;
  endfor;
  return n;
end;

procedure reset_all();
begin
  entry_credit := NENT;
  for p: port_t do
    data_credit[p] := NBEATS;
    id_credit[p] := NIDS;
    for i: id_t do
      id_busy[p][i] := false;
      id_free[p][i] := false;
      undefine mem[p][i];
      mem[p][i].live := false;
      undefine idt[p][i];
      idt[p][i].live := false;
    endfor;
    undefine pend[p];
    pend[p].valid := false;
  endfor;
  for t: tag_t do
    ctl_out[t] := 0;
    mem_ctl[t] := 0;
    ctl_count[t] := 0;
  endfor;
  alloc_ptr := 0;
  alloc_seq := 0;
  undefine alloc_msg;
  alloc_msg.valid := false;
  undefine free_msg;
  free_msg.valid := false;
  strays := STRAYS;
  for e: ent_t do
    undefine ents[e];
    ents[e].live := false;
    ents[e].released := false;
  endfor;
  rel_ptr := 0;
  rel_seq := 0;
  tail := 0;
  backward := false;
  undefine drd;
  drd.valid := false;
  for s: land_t do
    undefine land[s];
    land[s].live := false;
  endfor;
end;

startstate
begin
  reset_all();
  resets := 0;
end;

-- Reset of the engine and its memory. The ghost count allows one, so the
-- states after it are checked for deadlock without a way out by reset.
rule "reset with direct reads outstanding"
  resets = 0 & backward & !direct_idle()
==>
begin
  reset_all();
  resets := 1;
end;

-- Barrier of a backward job
rule "command processor starts a backward job"
  !backward & issuer_drained()
==>
begin
  backward := true;
end;

rule "backward job completes"
  backward & direct_idle() & issuer_drained()
==>
begin
  backward := false;
end;

-- Gradient unit reserves landing space, then asks for the read
ruleset s: land_t; p: port_t; k: kind_t do
  rule "gradient unit asks for a direct read"
    backward & k != K_POISON & !land[s].live & !drd.valid
  ==>
  begin
    land[s].live := true;
    land[s].port := p;
    land[s].beats := (k = K_ONE1 ? 1 : 2);
    for b: lbeat_t do
      land[s].got[b] := false;
    endfor;
    drd.valid := true;
    drd.slot := s;
    drd.port := p;
    drd.kind := k;
  end;
endruleset;

-- Issuer takes a direct read on the row path, with IDs and no entry
rule "issuer takes a direct read"
  drd.valid & !pend[drd.port].valid &
  id_credit[drd.port] >= (drd.kind = K_SPLIT ? 2 : 1)
==>
var p: port_t;
begin
  p := drd.port;
  id_credit[p] := id_credit[p] - (drd.kind = K_SPLIT ? 2 : 1);
  pend[p].valid := true;
  pend[p].direct := true;
  undefine pend[p].ent;
  undefine pend[p].seq;
  pend[p].slot := drd.slot;
  pend[p].beat := 0;
  pend[p].bursts := (drd.kind = K_SPLIT ? 2 : 1);
  pend[p].len := (drd.kind = K_ONE2 ? 2 : 1);
  undefine drd;
  drd.valid := false;
end;

-- Gradient unit frees a slot once every beat has landed
ruleset s: land_t do
  rule "gradient unit frees a landing slot"
    land[s].live & land[s].got[0] & (land[s].beats = 1 | land[s].got[1])
  ==>
  begin
    undefine land[s];
    land[s].live := false;
  end;
endruleset;

-- Issuer reserves an entry, data-store beats and IDs for the next row
ruleset p: port_t; k: kind_t do
  rule "issuer reserves a row"
    !backward & entry_credit > 0 & !alloc_msg.valid &
    (k = K_POISON |
     (!pend[p].valid &
      data_credit[p] >= (k = K_ONE1 ? 1 : 2) &
      id_credit[p] >= (k = K_SPLIT ? 2 : 1)))
  ==>
  var len: len_t; bursts: bursts_t; beats: beats_t;
  begin
    len := (k = K_ONE2 ? 2 : 1);
    bursts := (k = K_POISON ? 0 : (k = K_SPLIT ? 2 : 1));
    beats := (k = K_POISON ? 0 : (k = K_ONE1 ? 1 : 2));
    entry_credit := entry_credit - 1;
    alloc_msg.valid := true;
    alloc_msg.ent := alloc_ptr;
    alloc_msg.port := p;
    alloc_msg.bursts := bursts;
    alloc_msg.beats := beats;
    alloc_msg.seq := alloc_seq;
    if k != K_POISON then
      data_credit[p] := data_credit[p] - beats;
      id_credit[p] := id_credit[p] - bursts;
      pend[p].valid := true;
      pend[p].direct := false;
      undefine pend[p].slot;
      undefine pend[p].beat;
      pend[p].ent := alloc_ptr;
      pend[p].seq := alloc_seq;
      pend[p].bursts := bursts;
      pend[p].len := len;
    endif;
    alloc_ptr := next_ent(alloc_ptr);
    alloc_seq := next_seq(alloc_seq);
  end;
endruleset;

-- Reorder buffer writes the row table
rule "rob takes the allocation"
  alloc_msg.valid
==>
begin
  assert !ents[alloc_msg.ent].live "allocation of a live entry";
  ents[alloc_msg.ent].live := true;
  ents[alloc_msg.ent].released := false;
  ents[alloc_msg.ent].bursts := alloc_msg.bursts;
  ents[alloc_msg.ent].err := false;
  ents[alloc_msg.ent].gerr := false;
  ents[alloc_msg.ent].port := alloc_msg.port;
  ents[alloc_msg.ent].beats := alloc_msg.beats;
  ents[alloc_msg.ent].seq := alloc_msg.seq;
  undefine alloc_msg;
  alloc_msg.valid := false;
end;

-- Issuer drives a row burst with a free ID and the memory accepts it.
-- The ID-table write reaches the reorder buffer one cycle after the
-- address is accepted, before any beat can return, so the model takes
-- the three steps as one. The allocation register is written in the
-- cycle the row enters the port queue, so it is seen first.
ruleset p: port_t; i: id_t do
  rule "issuer drives a row address"
    pend[p].valid & !id_busy[p][i] &
    (pend[p].direct | !(alloc_msg.valid & alloc_msg.ent = pend[p].ent))
  ==>
  begin
    assert !mem[p][i].live & !idt[p][i].live & !id_free[p][i] "live ID reissued";
    id_busy[p][i] := true;
    mem[p][i].live := true;
    mem[p][i].direct := pend[p].direct;
    mem[p][i].left := pend[p].len;
    idt[p][i].live := true;
    idt[p][i].direct := pend[p].direct;
    if pend[p].direct then
      mem[p][i].slot := pend[p].slot;
      mem[p][i].beat := pend[p].beat;
      idt[p][i].slot := pend[p].slot;
      idt[p][i].beat := pend[p].beat;
      if pend[p].bursts = 2 then
        pend[p].beat := pend[p].beat + pend[p].len;
      endif;
    else
      mem[p][i].ent := pend[p].ent;
      mem[p][i].seq := pend[p].seq;
      idt[p][i].ent := pend[p].ent;
    endif;
    if pend[p].bursts = 1 then
      undefine pend[p];
      pend[p].valid := false;
    else
      pend[p].bursts := 1;
    endif;
  end;
endruleset;

-- Control reads on port 0, several on one tag, returned in issue order
ruleset t: tag_t do
  rule "requester drives a control read"
    ctl_out[t] < NCTL
  ==>
  begin
    assert mem_ctl[t] = ctl_out[t] & ctl_count[t] = ctl_out[t] "control bursts miscounted";
    ctl_out[t] := ctl_out[t] + 1;
    mem_ctl[t] := mem_ctl[t] + 1;
    ctl_count[t] := ctl_count[t] + 1;
  end;
endruleset;

-- Memory returns any beat of any live burst, in any order, with or
-- without an error
ruleset p: port_t; i: id_t; e: boolean do
  rule "memory returns a row beat"
    mem[p][i].live & !mem[p][i].direct
  ==>
  var last: boolean; ent: ent_t;
  begin
    last := (mem[p][i].left = 1);
    assert idt[p][i].live "row beat dropped as stray";
    assert !idt[p][i].direct "row beat sent to the gradient unit";
    ent := idt[p][i].ent;
    assert ent = mem[p][i].ent & ents[ent].live & ents[ent].seq = mem[p][i].seq
      "beat written to the wrong row";
    assert ents[ent].port = p "beat on the wrong port";
    assert ents[ent].bursts > 0 "beat for a complete row";
    if e then
      ents[ent].err := true;
      ents[ent].gerr := true;
    endif;
    if last then
      ents[ent].bursts := ents[ent].bursts - 1;
      undefine idt[p][i];
      idt[p][i].live := false;
      assert !id_free[p][i] "double id free";
      id_free[p][i] := true;
      undefine mem[p][i];
      mem[p][i].live := false;
    else
      mem[p][i].left := mem[p][i].left - 1;
    endif;
  end;
endruleset;

-- Direct beats pass to the gradient unit with their slot and landing
-- beat. An error only travels with the beat, so it is not modelled.
ruleset p: port_t; i: id_t do
  rule "memory returns a direct beat"
    mem[p][i].live & mem[p][i].direct
  ==>
  var s: land_t; b: lbeat_t;
  begin
    assert idt[p][i].live "direct beat dropped as stray";
    assert idt[p][i].direct "direct beat written to a row";
    s := idt[p][i].slot;
    b := idt[p][i].beat;
    assert s = mem[p][i].slot & b = mem[p][i].beat "direct beat landed in the wrong place";
    assert land[s].live & land[s].port = p "direct beat without reserved space";
    assert b < land[s].beats & !land[s].got[b] "direct beat outside its slot or landed twice";
    land[s].got[b] := true;
    if mem[p][i].left = 1 then
      undefine idt[p][i];
      idt[p][i].live := false;
      assert !id_free[p][i] "double id free";
      id_free[p][i] := true;
      undefine mem[p][i];
      mem[p][i].live := false;
    else
      mem[p][i].left := mem[p][i].left - 1;
      mem[p][i].beat := b + 1;
      idt[p][i].beat := b + 1;
    endif;
  end;
endruleset;

ruleset t: tag_t do
  rule "memory returns a control beat"
    mem_ctl[t] > 0
  ==>
  begin
    assert ctl_count[t] > 0 "control beat dropped as stray";
    ctl_count[t] := ctl_count[t] - 1;
    mem_ctl[t] := mem_ctl[t] - 1;
    ctl_out[t] := ctl_out[t] - 1;
  end;
endruleset;

-- Memory sends a beat on an ID with nothing outstanding
ruleset p: port_t; i: id_t do
  rule "memory sends a stray row beat"
    strays > 0 & !mem[p][i].live
  ==>
  begin
    strays := strays - 1;
    assert !idt[p][i].live "stray beat accepted";
  end;
endruleset;

ruleset t: tag_t do
  rule "memory sends a stray control beat"
    strays > 0 & mem_ctl[t] = 0
  ==>
  begin
    strays := strays - 1;
    assert ctl_count[t] = 0 "stray control beat accepted";
  end;
endruleset;

-- Issuer takes an ID back
ruleset p: port_t; i: id_t do
  rule "issuer frees an id"
    id_free[p][i]
  ==>
  begin
    assert id_busy[p][i] "free of an idle id";
    id_busy[p][i] := false;
    id_credit[p] := id_credit[p] + 1;
    id_free[p][i] := false;
  end;
endruleset;

-- Release in row order once every burst of the row is complete
rule "rob releases a row"
  ents[rel_ptr].live & !ents[rel_ptr].released & ents[rel_ptr].bursts = 0
==>
begin
  assert ents[rel_ptr].seq = rel_seq "row released out of order";
  assert ents[rel_ptr].err = ents[rel_ptr].gerr "error lost";
  ents[rel_ptr].released := true;
  rel_ptr := next_ent(rel_ptr);
  rel_seq := next_seq(rel_seq);
end;

-- Reclaim in allocation order
rule "rob frees the tail entry"
  ents[tail].live & ents[tail].released & !free_msg.valid
==>
begin
  free_msg.valid := true;
  free_msg.port := ents[tail].port;
  free_msg.beats := ents[tail].beats;
  undefine ents[tail];
  ents[tail].live := false;
  ents[tail].released := false;
  tail := next_ent(tail);
end;

rule "issuer takes the entry back"
  free_msg.valid
==>
begin
  assert entry_credit < NENT "entry credit overflow";
  entry_credit := entry_credit + 1;
  assert data_credit[free_msg.port] + free_msg.beats <= NBEATS "data credit overflow";
  data_credit[free_msg.port] := data_credit[free_msg.port] + free_msg.beats;
  undefine free_msg;
  free_msg.valid := false;
end;

-- Nothing lost
invariant "entries conserved"
  entry_credit + live_entries() + (alloc_msg.valid ? 1 : 0) + (free_msg.valid ? 1 : 0) = NENT;

invariant "data-store beats conserved"
  forall p: port_t do
    data_credit[p] + live_beats(p) +
    (alloc_msg.valid & alloc_msg.port = p ? alloc_msg.beats : 0) +
    (free_msg.valid & free_msg.port = p ? free_msg.beats : 0) = NBEATS
  endforall;

invariant "ids conserved"
  forall p: port_t do
    id_credit[p] + (pend[p].valid ? pend[p].bursts : 0) + busy_ids(p) = NIDS
  endforall;

invariant "busy ids are outstanding"
  forall p: port_t do forall i: id_t do
    id_busy[p][i] = (mem[p][i].live | id_free[p][i])
  endforall endforall;

invariant "direct reads share no port's IDs with row bursts"
  forall p: port_t do
    live_bursts(p, true) = 0 | live_bursts(p, false) = 0
  endforall;

invariant "no row burst in a backward job"
  !backward | forall p: port_t do live_bursts(p, false) = 0 endforall;

invariant "direct bursts fit their slots"
  forall p: port_t do forall i: id_t do
    !mem[p][i].live | !mem[p][i].direct |
    (land[mem[p][i].slot].live & mem[p][i].beat + mem[p][i].left <= land[mem[p][i].slot].beats)
  endforall endforall;

invariant "id table follows the memory"
  forall p: port_t do forall i: id_t do
    idt[p][i].live = mem[p][i].live
  endforall endforall;

-- From every state the engine can drain, so nothing deadlocks
liveness "everything can drain"
  entry_credit = NENT & direct_idle() &
  forall p: port_t do data_credit[p] = NBEATS & id_credit[p] = NIDS endforall;
