-- key-exchange channel receive side at the level of whole frames and jobs

const
  NSEQ: 3;          -- sequence numbers 1..NSEQ under one key
  NSLOT: 3;         -- receive slots
  NKEY: 2;          -- channel keys the far end uses, 0 is the cleared key
  NREPLAY: 1;       -- copies of earlier frames sent again
  NFORGE: 1;        -- frames with a good FCS and a tag under no key we hold
  NBAD: 1;          -- frames that fail their FCS
  NLOAD: 1;         -- receive key loads
  NZERO: 1;         -- zeroize commands

  -- rule switches, true as the RTL must build it
  FILTER_QUEUED: true;   -- the early filter also compares with queued and running jobs
  KEYLESS_DROP: true;    -- with the receive key cleared, frames are dropped at their closing flag
  LOAD_BETWEEN: true;    -- a receive key load is installed only between jobs
  FLOOR_AT_PASS: true;   -- the engine compares with the floor at tag pass before it steps it
  FILTER_HELD: false;    -- the filter keeps the highest number ever queued instead of the live jobs
  RELOAD_QUIET: true;    -- the held key is reloaded only with no frame or job in progress
  INSTALL_ANY_QUEUE: true;  -- the install does not wait for the job list to empty
  DROP_COUNTED_ONCE: true;  -- a frame dropped in the deframer is counted at its end only

type
  slot_t: 0..NSLOT - 1;
  seq_t: 1..NSEQ;
  floor_t: 0..NSEQ;
  next_t: 1..NSEQ + 1;
  key_t: 0..NKEY;
  gkey_t: 1..NKEY;
  count_t: 0..NSLOT;
  open_t: 0..NSLOT + 1;
  sstate_t: enum { S_FREE, S_STORE, S_QUEUED, S_READY, S_READ };
  dmode_t: enum { D_IDLE, D_STORE, D_OVERRUN, D_KEYDROP };
  cause_t: enum { C_ACCEPT, C_FCS, C_REPLAY, C_TAG, C_OVERRUN, C_KEY };

  -- key 0 frames are forgeries: with the cleared key, anyone can compute their tag
  frame_t: record
    key: key_t;
    seq: seq_t;
  end;

var
  -- far end
  tx_key: gkey_t;
  tx_next: next_t;
  sent: array [gkey_t] of array [seq_t] of boolean;

  -- line faults and events used so far
  nreplay: 0..NREPLAY;
  nforge: 0..NFORGE;
  nbad: 0..NBAD;
  nload: 0..NLOAD;
  nzero: 0..NZERO;

  -- deframer
  dfr_mode: dmode_t;
  dfr_slot: slot_t;
  dfr_frame: frame_t;

  -- slots
  st: array [slot_t] of sstate_t;
  msg: array [slot_t] of frame_t;

  -- job queue in frame-close order, and the running job
  jobq: array [0..NSLOT - 1] of slot_t;
  jobq_n: count_t;
  run_valid: boolean;
  run_slot: slot_t;
  run_key: key_t;

  -- messages that passed, oldest first, and the read slot
  readyq: array [0..NSLOT - 1] of slot_t;
  readyq_n: count_t;
  read_valid: boolean;
  read_slot: slot_t;

  -- keys and floor
  rx_key: key_t;
  floor: floor_t;
  hkey_busy: boolean;
  ld_pend: boolean;
  ld_key: key_t;
  ld_floor: floor_t;
  zero_busy: boolean;

  -- observers
  inst_floor: floor_t;
  passed: array [gkey_t] of array [seq_t] of boolean;
  delivered: array [gkey_t] of array [seq_t] of boolean;
  last_del: array [gkey_t] of floor_t;
  open_frames: open_t;
  fresh: boolean;
  dr21: boolean;
  lost_fcs: array [gkey_t] of array [seq_t] of boolean;
  held_max: floor_t;
  saved_floor: floor_t;

-- helpers

function queued_max(): floor_t;
var m: floor_t;
begin
  m := floor;
  if FILTER_HELD then
    if held_max > m then m := held_max; endif;
  elsif FILTER_QUEUED then
    for i: 0..NSLOT - 1 do
      if i < jobq_n then
        if msg[jobq[i]].seq > m then m := msg[jobq[i]].seq; endif;
      endif;
    endfor;
    if run_valid then
      if msg[run_slot].seq > m then m := msg[run_slot].seq; endif;
    endif;
  endif;
  return m;
end;

procedure free_slot(s: slot_t);
begin
  st[s] := S_FREE;
  undefine msg[s];
end;

-- every frame that arrives ends here or in a ready slot, once
procedure resolve(c: cause_t);
begin
  if open_frames = 0 then
    error "a frame is counted twice";
  endif;
  open_frames := open_frames - 1;
end;

procedure close_deframer();
begin
  dfr_mode := D_IDLE;
  undefine dfr_slot;
  undefine dfr_frame;
end;

procedure open_frame(f: frame_t);
var found: boolean;
begin
  open_frames := open_frames + 1;
  dfr_frame := f;
  if zero_busy then
    dfr_mode := D_KEYDROP;
    return;
  endif;
  found := false;
  for s: slot_t do
    if !found & st[s] = S_FREE then
      found := true;
      dfr_slot := s;
    endif;
  endfor;
  if found then
    dfr_mode := D_STORE;
    st[dfr_slot] := S_STORE;
    msg[dfr_slot] := f;
  else
    dfr_mode := D_OVERRUN;
  endif;
end;

procedure push_job(s: slot_t);
begin
  jobq[jobq_n] := s;
  jobq_n := jobq_n + 1;
end;

procedure drop_jobs();
begin
  for i: 0..NSLOT - 1 do
    if i < jobq_n then
      resolve(C_KEY);
      free_slot(jobq[i]);
    endif;
    undefine jobq[i];
  endfor;
  jobq_n := 0;
end;

-- the deframer's frame is counted as a key drop at its end, and its slot is freed now
procedure key_drop_deframer();
begin
  if !DROP_COUNTED_ONCE & dfr_mode != D_IDLE then
    resolve(C_KEY);
  endif;
  if dfr_mode = D_STORE then
    free_slot(dfr_slot);
    undefine dfr_slot;
    dfr_mode := D_KEYDROP;
  endif;
end;

-- far end

rule "far end sends the next message"
  dfr_mode = D_IDLE & tx_next <= NSEQ
==>
var f: frame_t;
begin
  f.key := tx_key;
  f.seq := tx_next;
  sent[tx_key][tx_next] := true;
  tx_next := tx_next + 1;
  open_frame(f);
end;

rule "far end changes key"
  tx_key < NKEY
==>
begin
  tx_key := tx_key + 1;
  tx_next := 1;
end;

ruleset k: gkey_t; q: seq_t do
  rule "copy of an earlier frame"
    dfr_mode = D_IDLE & sent[k][q] & nreplay < NREPLAY
  ==>
  var f: frame_t;
  begin
    nreplay := nreplay + 1;
    f.key := k;
    f.seq := q;
    open_frame(f);
  end;
end;

ruleset q: seq_t do
  rule "forged frame"
    dfr_mode = D_IDLE & nforge < NFORGE
  ==>
  var f: frame_t;
  begin
    nforge := nforge + 1;
    fresh := false;
    f.key := 0;
    f.seq := q;
    open_frame(f);
  end;
end;

-- deframer at the closing flag

ruleset bad: boolean do
  rule "closing flag"
    dfr_mode != D_IDLE & (!bad | nbad < NBAD)
  ==>
  var s: slot_t;
  begin
    if bad then nbad := nbad + 1; endif;
    switch dfr_mode
    case D_OVERRUN:
      resolve(C_OVERRUN);
    case D_KEYDROP:
      resolve(C_KEY);
    else
      s := dfr_slot;
      if bad then
        if dfr_frame.key != 0 then lost_fcs[dfr_frame.key][dfr_frame.seq] := true; endif;
        resolve(C_FCS);
        free_slot(s);
      elsif dfr_frame.seq <= queued_max() then
        if dfr_frame.seq > floor & jobq_n = 0 & !run_valid then
          error "a frame above the floor is refused with no job waiting";
        endif;
        -- the copy of a message lost by its FCS, refused only because a later job waits
        if dfr_frame.key != 0 & dfr_frame.seq > floor then
          dr21 := dr21 | lost_fcs[dfr_frame.key][dfr_frame.seq];
        endif;
        resolve(C_REPLAY);
        free_slot(s);
      elsif KEYLESS_DROP & rx_key = 0 then
        resolve(C_KEY);
        free_slot(s);
      else
        st[s] := S_QUEUED;
        push_job(s);
        if FILTER_HELD then held_max := dfr_frame.seq; endif;
      endif;
    endswitch;
    close_deframer();
  end;
end;

-- engine

rule "job starts"
  !run_valid & jobq_n > 0 & !hkey_busy & !zero_busy & !ld_pend &
  (!KEYLESS_DROP | rx_key != 0)
==>
begin
  run_valid := true;
  run_slot := jobq[0];
  run_key := rx_key;
  for i: 0..NSLOT - 2 do
    if i + 1 < jobq_n then jobq[i] := jobq[i + 1]; else undefine jobq[i]; endif;
  endfor;
  undefine jobq[NSLOT - 1];
  jobq_n := jobq_n - 1;
end;

-- tag compare, floor step at tag pass, and the whole decrypt
rule "job finishes"
  run_valid
==>
var f: frame_t;
var s: slot_t;
begin
  s := run_slot;
  f := msg[s];
  if rx_key != run_key then
    error "a job finishes under a key other than the one it started under";
  endif;
  if f.key != run_key then
    resolve(C_TAG);
    free_slot(s);
  elsif !FLOOR_AT_PASS | f.seq > floor then
    if f.seq < floor then
      error "the floor falls without a key load or zeroize";
    endif;
    floor := f.seq;
    if f.key = 0 then
      error "a forged message passes";
    endif;
    if passed[f.key][f.seq] then
      error "a message passes twice";
    endif;
    passed[f.key][f.seq] := true;
    fresh := true;
    resolve(C_ACCEPT);
    st[s] := S_READY;
    readyq[readyq_n] := s;
    readyq_n := readyq_n + 1;
  else
    resolve(C_REPLAY);
    free_slot(s);
  endif;
  run_valid := false;
  undefine run_slot;
  undefine run_key;
end;

-- receive key load and zeroize

-- a new key comes with floor 0, the key held before with the floor software saved
ruleset k: gkey_t do
  rule "receive key load"
    nload < NLOAD &
    (k != 1 | rx_key = 0 | !RELOAD_QUIET | (dfr_mode = D_IDLE & jobq_n = 0 & !run_valid))
  ==>
  begin
    nload := nload + 1;
    ld_pend := true;
    ld_key := k;
    if k = 1 then
      ld_floor := (rx_key = 1 ? floor : saved_floor);
    else
      ld_floor := 0;
    endif;
  end;
end;

rule "receive key installed"
  ld_pend & (!LOAD_BETWEEN | !run_valid) & !zero_busy & (INSTALL_ANY_QUEUE | jobq_n = 0)
==>
begin
  drop_jobs();
  key_drop_deframer();
  rx_key := ld_key;
  floor := ld_floor;
  inst_floor := ld_floor;
  held_max := 0;
  hkey_busy := true;
  ld_pend := false;
  undefine ld_key;
  undefine ld_floor;
end;

rule "hash key job ends"
  hkey_busy & !run_valid
==>
begin
  hkey_busy := false;
end;

rule "zeroize"
  nzero < NZERO
==>
begin
  nzero := nzero + 1;
  zero_busy := true;
  if run_valid then
    resolve(C_KEY);
    free_slot(run_slot);
    run_valid := false;
    undefine run_slot;
    undefine run_key;
  endif;
  drop_jobs();
  key_drop_deframer();
  -- messages that passed are lost with their slots, counted as accepted already
  for i: 0..NSLOT - 1 do
    if i < readyq_n then free_slot(readyq[i]); endif;
    undefine readyq[i];
  endfor;
  readyq_n := 0;
  if read_valid then
    free_slot(read_slot);
    read_valid := false;
    undefine read_slot;
  endif;
  saved_floor := floor;
  rx_key := 0;
  floor := 0;
  inst_floor := 0;
  held_max := 0;
  hkey_busy := false;
  ld_pend := false;
  undefine ld_key;
  undefine ld_floor;
end;

rule "zeroize ends"
  zero_busy
==>
begin
  zero_busy := false;
end;

-- software

rule "read slot taken"
  !read_valid & readyq_n > 0
==>
var f: frame_t;
begin
  read_valid := true;
  read_slot := readyq[0];
  for i: 0..NSLOT - 2 do
    if i + 1 < readyq_n then readyq[i] := readyq[i + 1]; else undefine readyq[i]; endif;
  endfor;
  undefine readyq[NSLOT - 1];
  readyq_n := readyq_n - 1;
  st[read_slot] := S_READ;

  f := msg[read_slot];
  if f.key = 0 then
    error "software reads a message that was never sent";
  endif;
  if !sent[f.key][f.seq] then
    error "software reads a message that was never sent";
  endif;
  if delivered[f.key][f.seq] then
    error "software reads a message twice";
  endif;
  if f.seq <= last_del[f.key] then
    error "software reads sequence numbers out of order under one key";
  endif;
  delivered[f.key][f.seq] := true;
  last_del[f.key] := f.seq;
end;

rule "release"
  read_valid
==>
begin
  free_slot(read_slot);
  read_valid := false;
  undefine read_slot;
end;

startstate
begin
  tx_key := 1;
  tx_next := 1;
  for k: gkey_t do
    for q: seq_t do
      sent[k][q] := false;
      passed[k][q] := false;
      delivered[k][q] := false;
      lost_fcs[k][q] := false;
    endfor;
    last_del[k] := 0;
  endfor;
  nreplay := 0;
  nforge := 0;
  nbad := 0;
  nload := 0;
  nzero := 0;
  dfr_mode := D_IDLE;
  undefine dfr_slot;
  undefine dfr_frame;
  for s: slot_t do
    st[s] := S_FREE;
    undefine msg[s];
  endfor;
  for i: 0..NSLOT - 1 do
    undefine jobq[i];
    undefine readyq[i];
  endfor;
  jobq_n := 0;
  run_valid := false;
  undefine run_slot;
  undefine run_key;
  readyq_n := 0;
  read_valid := false;
  undefine read_slot;
  rx_key := 1;
  floor := 0;
  hkey_busy := false;
  ld_pend := false;
  undefine ld_key;
  undefine ld_floor;
  zero_busy := false;
  inst_floor := 0;
  open_frames := 0;
  fresh := true;
  dr21 := false;
  held_max := 0;
  saved_floor := 0;
end;

-- ownership of the slots

invariant "the deframer owns exactly the slot it stores into"
  forall s: slot_t do
    (st[s] = S_STORE) = (dfr_mode = D_STORE & dfr_slot = s)
  endforall;

invariant "queued slots are exactly the job list and the running job"
  forall s: slot_t do
    (st[s] = S_QUEUED) =
      ((exists i: 0..NSLOT - 1 do i < jobq_n & jobq[i] = s endexists) | (run_valid & run_slot = s))
  endforall;

invariant "ready slots are exactly the ready list"
  forall s: slot_t do
    (st[s] = S_READY) = (exists i: 0..NSLOT - 1 do i < readyq_n & readyq[i] = s endexists)
  endforall;

invariant "the read slot is the only slot being read"
  forall s: slot_t do
    (st[s] = S_READ) = (read_valid & read_slot = s)
  endforall;

invariant "no slot is listed twice"
  forall i: 0..NSLOT - 1 do
    forall j: 0..NSLOT - 1 do
      (i < j & j < jobq_n -> jobq[i] != jobq[j]) &
      (i < j & j < readyq_n -> readyq[i] != readyq[j])
    endforall
  endforall;

-- counting

invariant "every open frame is in the deframer or a job"
  open_frames = (dfr_mode = D_IDLE ? 0 : 1) +
    (run_valid ? 1 : 0) + jobq_n;

-- floor and order

invariant "the floor is the installed floor or a message that passed under the current key"
  floor = inst_floor | (rx_key != 0 & passed[rx_key][floor]);

invariant "every message that passed under the current key lies at or below the floor"
  rx_key = 0 | forall q: seq_t do passed[rx_key][q] -> q <= floor endforall;

invariant "queued jobs rise above the floor in close order"
  !FILTER_QUEUED | FILTER_HELD |
  forall i: 0..NSLOT - 1 do
    (i < jobq_n -> msg[jobq[i]].seq > floor &
      (!run_valid | msg[jobq[i]].seq > msg[run_slot].seq) &
      (i = 0 | msg[jobq[i]].seq > msg[jobq[i - 1]].seq))
  endforall;

-- progress, in a form that zeroize cannot satisfy on the way
invariant "a pending key load waits only for the running job or a zeroize"
  !ld_pend | run_valid | zero_busy | INSTALL_ANY_QUEUE | jobq_n = 0;

invariant "queued jobs wait only for the running job, the hash key job, a key load or a zeroize"
  jobq_n = 0 | run_valid | hkey_busy | zero_busy | ld_pend | rx_key != 0 | !KEYLESS_DROP;


liveness "a free slot can always be had"
  exists s: slot_t do st[s] = S_FREE endexists;

liveness "a pending key load is installed"
  !ld_pend;

liveness "after a forged frame a fresh message can still pass"
  fresh | tx_next > NSEQ | tx_key != rx_key | rx_key = 0;

cover "a copy of a message lost by its FCS refused while a later job waits" dr21;
