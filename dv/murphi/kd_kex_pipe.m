-- key-exchange channel receive side, one step a pclk cycle, every register written at the edge

const
  NSEQ: 3;          -- sequence numbers 1..NSEQ under one key
  NSLOT: 2;         -- receive slots
  NKEY: 2;          -- channel keys the far end uses, 0 is the cleared key
  NREPLAY: 1;       -- copies of earlier frames sent again
  NFORGE: 1;        -- frames with a good FCS and a tag under no key we hold
  NBAD: 1;          -- frames that fail their FCS
  NLOAD: 1;         -- receive key loads
  NZERO: 1;         -- zeroize commands

  -- rule switches, true as the RTL must build it
  CLOSE_AT_INSTALL_DROPS: true;  -- a frame closing in the install cycle is a key drop
  ZERO_WINS: true;               -- nothing but zeroize is written in its own cycle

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
  eng_t: enum { E_IDLE, E_HASH, E_DECRYPT, E_DONE, E_HKEY };
  line_t: enum { L_NONE, L_OPEN, L_CLOSE, L_BAD };

  frame_t: record
    key: key_t;
    seq: seq_t;
  end;

  regs_t: record
    -- far end and line budgets
    tx_key: gkey_t;
    tx_next: next_t;
    sent: array [gkey_t] of array [seq_t] of boolean;
    nreplay: 0..NREPLAY;
    nforge: 0..NFORGE;
    nbad: 0..NBAD;
    nload: 0..NLOAD;
    nzero: 0..NZERO;

    -- deframer
    dfr_mode: dmode_t;
    dfr_slot: slot_t;
    dfr_frame: frame_t;

    -- slot states and their header registers
    st: array [slot_t] of sstate_t;
    msg: array [slot_t] of frame_t;

    -- job list, engine
    jobq: array [0..NSLOT - 1] of slot_t;
    jobq_n: count_t;
    eng: eng_t;
    eng_slot: slot_t;
    eng_key: key_t;
    eng_ok: boolean;

    -- ready list and read slot
    readyq: array [0..NSLOT - 1] of slot_t;
    readyq_n: count_t;
    read_valid: boolean;
    read_slot: slot_t;

    -- keys and floor
    rx_key: key_t;
    floor: floor_t;
    ld_pend: boolean;
    ld_key: key_t;
    ld_floor: floor_t;
    zero_busy: boolean;

    -- observers
    inst_floor: floor_t;
    saved_floor: floor_t;
    passed: array [gkey_t] of array [seq_t] of boolean;
    delivered: array [gkey_t] of array [seq_t] of boolean;
    last_del: array [gkey_t] of floor_t;
    open_frames: open_t;
    lost_fcs: array [gkey_t] of array [seq_t] of boolean;
    dr21: boolean;
    close_install: boolean;
    zero_pass: boolean;
  end;

var
  r: regs_t;

-- helpers on the next state

procedure resolve(var n: regs_t);
begin
  if n.open_frames = 0 then
    error "a frame is counted twice";
  endif;
  n.open_frames := n.open_frames - 1;
end;

procedure free_slot(var n: regs_t; s: slot_t);
begin
  n.st[s] := S_FREE;
  undefine n.msg[s];
end;

procedure clear_deframer(var n: regs_t);
begin
  n.dfr_mode := D_IDLE;
  undefine n.dfr_slot;
  undefine n.dfr_frame;
end;

procedure pop_job(var n: regs_t);
begin
  for i: 0..NSLOT - 2 do
    if i + 1 < n.jobq_n then n.jobq[i] := n.jobq[i + 1]; else undefine n.jobq[i]; endif;
  endfor;
  undefine n.jobq[NSLOT - 1];
  n.jobq_n := n.jobq_n - 1;
end;

procedure pop_ready(var n: regs_t);
begin
  for i: 0..NSLOT - 2 do
    if i + 1 < n.readyq_n then n.readyq[i] := n.readyq[i + 1]; else undefine n.readyq[i]; endif;
  endfor;
  undefine n.readyq[NSLOT - 1];
  n.readyq_n := n.readyq_n - 1;
end;

procedure clear_engine(var n: regs_t);
begin
  n.eng := E_IDLE;
  undefine n.eng_slot;
  undefine n.eng_key;
  undefine n.eng_ok;
end;

-- every job of the list, from the registers, dropped in the next state
procedure drop_jobs(var n: regs_t);
begin
  for i: 0..NSLOT - 1 do
    if i < r.jobq_n then
      resolve(n);
      free_slot(n, r.jobq[i]);
    endif;
    undefine n.jobq[i];
  endfor;
  n.jobq_n := 0;
end;

-- early filter bound from the registers: floor, queued jobs and the receive job in the engine
function filter_max(): floor_t;
var m: floor_t;
begin
  m := r.floor;
  for i: 0..NSLOT - 1 do
    if i < r.jobq_n then
      if r.msg[r.jobq[i]].seq > m then m := r.msg[r.jobq[i]].seq; endif;
    endif;
  endfor;
  if r.eng = E_HASH | r.eng = E_DECRYPT | r.eng = E_DONE then
    if r.msg[r.eng_slot].seq > m then m := r.msg[r.eng_slot].seq; endif;
  endif;
  return m;
end;

-- one pclk cycle

procedure cycle(line: line_t; f: frame_t; ld: boolean; ldk: gkey_t; zz: boolean; rel: boolean;
                adv: boolean);
var n: regs_t;
var s: slot_t;
var found: boolean;
var installing: boolean;
var g: frame_t;
begin
  n := r;

  -- cover flags hold for one state only, so that they do not multiply the states
  n.dr21 := false;
  n.close_install := false;
  n.zero_pass := false;

  -- zeroize: stop, clear and free everything at this edge
  if zz then
    n.nzero := n.nzero + 1;
    if r.eng = E_HASH | r.eng = E_DECRYPT | r.eng = E_DONE then
      if r.eng = E_HASH & adv & r.msg[r.eng_slot].key = r.eng_key then
        n.zero_pass := true;
      endif;
      resolve(n);
      free_slot(n, r.eng_slot);
    endif;
    clear_engine(n);
    drop_jobs(n);

    -- the deframer's frame is a key drop, counted at its end
    if r.dfr_mode = D_STORE then
      free_slot(n, r.dfr_slot);
      undefine n.dfr_slot;
      n.dfr_mode := D_KEYDROP;
    endif;
    if line = L_CLOSE | line = L_BAD then
      if line = L_BAD then n.nbad := n.nbad + 1; endif;
      resolve(n);
      clear_deframer(n);
    elsif line = L_OPEN then
      n.open_frames := n.open_frames + 1;
      n.dfr_mode := D_KEYDROP;
      n.dfr_frame := f;
    endif;

    -- messages that passed go with their slots, counted as accepted already
    for i: 0..NSLOT - 1 do
      if i < r.readyq_n then free_slot(n, r.readyq[i]); endif;
      undefine n.readyq[i];
    endfor;
    n.readyq_n := 0;
    if r.read_valid then
      free_slot(n, r.read_slot);
      n.read_valid := false;
      undefine n.read_slot;
    endif;

    n.saved_floor := r.floor;
    n.rx_key := 0;
    n.floor := 0;
    n.inst_floor := 0;
    n.zero_busy := true;
    n.ld_pend := false;
    undefine n.ld_key;
    undefine n.ld_floor;

    -- a load in the zeroize cycle waits for the zeroize to end
    if ld then
      n.nload := n.nload + 1;
      n.ld_pend := true;
      n.ld_key := ldk;
      n.ld_floor := (ldk = 1 ? r.floor : 0);
    endif;

    if !ZERO_WINS & r.eng = E_HASH & adv & r.msg[r.eng_slot].key = r.eng_key &
       r.msg[r.eng_slot].seq > r.floor then
      n.floor := r.msg[r.eng_slot].seq;
    endif;

    r := n;
    return;
  endif;

  -- read slot, from the ready list as it stood
  if !r.read_valid & r.readyq_n > 0 then
    n.read_valid := true;
    n.read_slot := r.readyq[0];
    n.st[r.readyq[0]] := S_READ;
    pop_ready(n);
    g := r.msg[r.readyq[0]];
    if g.key = 0 then
      error "software reads a message that was never sent";
    endif;
    if !r.sent[g.key][g.seq] then
      error "software reads a message that was never sent";
    endif;
    if r.delivered[g.key][g.seq] then
      error "software reads a message twice";
    endif;
    if g.seq <= r.last_del[g.key] then
      error "software reads sequence numbers out of order under one key";
    endif;
    n.delivered[g.key][g.seq] := true;
    n.last_del[g.key] := g.seq;
  endif;

  -- release
  if rel & r.read_valid then
    free_slot(n, r.read_slot);
    n.read_valid := false;
    undefine n.read_slot;
  endif;

  -- engine, and the install of a pending load between jobs
  installing := false;
  switch r.eng
  case E_IDLE:
    if r.ld_pend & !r.zero_busy then
      installing := true;
      drop_jobs(n);
      n.rx_key := r.ld_key;
      n.floor := r.ld_floor;
      n.inst_floor := r.ld_floor;
      n.ld_pend := false;
      undefine n.ld_key;
      undefine n.ld_floor;
      n.eng := E_HKEY;
    elsif r.jobq_n > 0 & !r.zero_busy & r.rx_key != 0 then
      n.eng := E_HASH;
      n.eng_slot := r.jobq[0];
      n.eng_key := r.rx_key;
      pop_job(n);
    endif;
  case E_HASH:
    if adv then
      if r.rx_key != r.eng_key then
        error "a job compares its tag under a key other than the one it started under";
      endif;
      g := r.msg[r.eng_slot];
      -- floor_ok from the floor register, the floor written at this edge
      if g.key = r.eng_key & g.seq > r.floor then
        n.floor := g.seq;
        n.eng := E_DECRYPT;
      else
        n.eng := E_DONE;
        n.eng_ok := false;
      endif;
    endif;
  case E_DECRYPT:
    if adv then
      n.eng := E_DONE;
      n.eng_ok := true;
    endif;
  case E_DONE:
    g := r.msg[r.eng_slot];
    resolve(n);
    if r.eng_ok then
      if r.rx_key != r.eng_key then
        error "a message decrypted under a key other than the one its tag passed under";
      endif;
      if g.key = 0 then
        error "a forged message passes";
      endif;
      if r.passed[g.key][g.seq] then
        error "a message passes twice";
      endif;
      n.passed[g.key][g.seq] := true;
      n.st[r.eng_slot] := S_READY;
      n.readyq[n.readyq_n] := r.eng_slot;
      n.readyq_n := n.readyq_n + 1;
    else
      free_slot(n, r.eng_slot);
    endif;
    clear_engine(n);
  case E_HKEY:
    if adv then n.eng := E_IDLE; endif;
  endswitch;

  -- key load pulse
  if ld then
    n.nload := n.nload + 1;
    n.ld_pend := true;
    n.ld_key := ldk;
    if ldk = 1 then
      n.ld_floor := (r.rx_key = 1 ? r.floor : r.saved_floor);
    else
      n.ld_floor := 0;
    endif;
  endif;

  if r.zero_busy & adv then
    n.zero_busy := false;
  endif;

  -- deframer
  if line = L_CLOSE | line = L_BAD then
    if line = L_BAD then n.nbad := n.nbad + 1; endif;
    switch r.dfr_mode
    case D_OVERRUN, D_KEYDROP:
      resolve(n);
    else
      s := r.dfr_slot;
      if installing then
        n.close_install := true;
      endif;
      if installing & CLOSE_AT_INSTALL_DROPS then
        resolve(n);
        free_slot(n, s);
      elsif line = L_BAD then
        if r.dfr_frame.key != 0 then n.lost_fcs[r.dfr_frame.key][r.dfr_frame.seq] := true; endif;
        resolve(n);
        free_slot(n, s);
      elsif r.dfr_frame.seq <= filter_max() then
        if r.dfr_frame.seq > r.floor & r.jobq_n = 0 & r.eng != E_HASH & r.eng != E_DECRYPT &
           r.eng != E_DONE then
          error "a frame above the floor is refused with no job waiting";
        endif;
        if r.dfr_frame.key != 0 & r.dfr_frame.seq > r.floor then
          n.dr21 := r.lost_fcs[r.dfr_frame.key][r.dfr_frame.seq];
        endif;
        resolve(n);
        free_slot(n, s);
      elsif r.rx_key = 0 then
        resolve(n);
        free_slot(n, s);
      else
        n.st[s] := S_QUEUED;
        n.jobq[n.jobq_n] := s;
        n.jobq_n := n.jobq_n + 1;
      endif;
    endswitch;
    clear_deframer(n);
  elsif line = L_OPEN then
    n.open_frames := n.open_frames + 1;
    n.dfr_frame := f;
    if r.zero_busy then
      n.dfr_mode := D_KEYDROP;
    else
      found := false;
      for t: slot_t do
        if !found & r.st[t] = S_FREE then
          found := true;
          s := t;
        endif;
      endfor;
      if found then
        n.dfr_mode := D_STORE;
        n.dfr_slot := s;
        n.st[s] := S_STORE;
        n.msg[s] := f;
      else
        n.dfr_mode := D_OVERRUN;
      endif;
    endif;
  elsif installing & r.dfr_mode = D_STORE then
    free_slot(n, r.dfr_slot);
    undefine n.dfr_slot;
    n.dfr_mode := D_KEYDROP;
  endif;

  if !installing & n.floor < r.floor then
    error "the floor falls without a key load or zeroize";
  endif;

  r := n;
end;

-- inputs of one cycle

ruleset ld: boolean; ldk: gkey_t; zz: boolean; rel: boolean; adv: boolean do
  rule "cycle"
    (!ld | (r.nload < NLOAD &
            (ldk != 1 | r.rx_key = 0 | (r.dfr_mode = D_IDLE & r.jobq_n = 0 & r.eng = E_IDLE)))) &
    (ld | ldk = 1) &
    (!zz | r.nzero < NZERO)
  ==>
  var f: frame_t;
  begin
    undefine f;
    cycle(L_NONE, f, ld, ldk, zz, rel, adv);
  end;

  rule "cycle, closing flag"
    r.dfr_mode != D_IDLE &
    (!ld | (r.nload < NLOAD &
            (ldk != 1 | r.rx_key = 0 | (r.dfr_mode = D_IDLE & r.jobq_n = 0 & r.eng = E_IDLE)))) &
    (ld | ldk = 1) &
    (!zz | r.nzero < NZERO)
  ==>
  var f: frame_t;
  begin
    undefine f;
    cycle(L_CLOSE, f, ld, ldk, zz, rel, adv);
  end;

  rule "cycle, closing flag after an FCS error"
    r.dfr_mode != D_IDLE & r.nbad < NBAD &
    (!ld | (r.nload < NLOAD &
            (ldk != 1 | r.rx_key = 0 | (r.dfr_mode = D_IDLE & r.jobq_n = 0 & r.eng = E_IDLE)))) &
    (ld | ldk = 1) &
    (!zz | r.nzero < NZERO)
  ==>
  var f: frame_t;
  begin
    undefine f;
    cycle(L_BAD, f, ld, ldk, zz, rel, adv);
  end;

  rule "cycle, next message opens"
    r.dfr_mode = D_IDLE & r.tx_next <= NSEQ &
    (!ld | (r.nload < NLOAD &
            (ldk != 1 | r.rx_key = 0 | (r.dfr_mode = D_IDLE & r.jobq_n = 0 & r.eng = E_IDLE)))) &
    (ld | ldk = 1) &
    (!zz | r.nzero < NZERO)
  ==>
  var f: frame_t;
  begin
    f.key := r.tx_key;
    f.seq := r.tx_next;
    r.sent[r.tx_key][r.tx_next] := true;
    r.tx_next := r.tx_next + 1;
    cycle(L_OPEN, f, ld, ldk, zz, rel, adv);
  end;
end;

ruleset k: gkey_t; q: seq_t do
  rule "cycle, copy of an earlier frame opens"
    r.dfr_mode = D_IDLE & r.sent[k][q] & r.nreplay < NREPLAY
  ==>
  var f: frame_t;
  begin
    r.nreplay := r.nreplay + 1;
    f.key := k;
    f.seq := q;
    cycle(L_OPEN, f, false, 1, false, false, true);
  end;
end;

ruleset q: seq_t do
  rule "cycle, forged frame opens"
    r.dfr_mode = D_IDLE & r.nforge < NFORGE
  ==>
  var f: frame_t;
  begin
    r.nforge := r.nforge + 1;
    f.key := 0;
    f.seq := q;
    cycle(L_OPEN, f, false, 1, false, false, true);
  end;
end;

rule "far end changes key"
  r.tx_key < NKEY
==>
begin
  r.tx_key := r.tx_key + 1;
  r.tx_next := 1;
end;

startstate
begin
  undefine r;
  r.tx_key := 1;
  r.tx_next := 1;
  for k: gkey_t do
    for q: seq_t do
      r.sent[k][q] := false;
      r.passed[k][q] := false;
      r.delivered[k][q] := false;
      r.lost_fcs[k][q] := false;
    endfor;
    r.last_del[k] := 0;
  endfor;
  r.nreplay := 0;
  r.nforge := 0;
  r.nbad := 0;
  r.nload := 0;
  r.nzero := 0;
  r.dfr_mode := D_IDLE;
  for s: slot_t do
    r.st[s] := S_FREE;
  endfor;
  r.jobq_n := 0;
  r.eng := E_IDLE;
  r.readyq_n := 0;
  r.read_valid := false;
  r.rx_key := 1;
  r.floor := 0;
  r.ld_pend := false;
  r.zero_busy := false;
  r.inst_floor := 0;
  r.saved_floor := 0;
  r.open_frames := 0;
  r.dr21 := false;
  r.close_install := false;
  r.zero_pass := false;
end;

-- ownership of the slots

invariant "the deframer owns exactly the slot it stores into"
  forall s: slot_t do
    (r.st[s] = S_STORE) = (r.dfr_mode = D_STORE & r.dfr_slot = s)
  endforall;

invariant "queued slots are exactly the job list and the engine's receive job"
  forall s: slot_t do
    (r.st[s] = S_QUEUED) =
      ((exists i: 0..NSLOT - 1 do i < r.jobq_n & r.jobq[i] = s endexists) |
       ((r.eng = E_HASH | r.eng = E_DECRYPT | r.eng = E_DONE) & r.eng_slot = s))
  endforall;

invariant "ready slots are exactly the ready list"
  forall s: slot_t do
    (r.st[s] = S_READY) = (exists i: 0..NSLOT - 1 do i < r.readyq_n & r.readyq[i] = s endexists)
  endforall;

invariant "the read slot is the only slot being read"
  forall s: slot_t do
    (r.st[s] = S_READ) = (r.read_valid & r.read_slot = s)
  endforall;

invariant "no slot is listed twice"
  forall i: 0..NSLOT - 1 do
    forall j: 0..NSLOT - 1 do
      (i < j & j < r.jobq_n -> r.jobq[i] != r.jobq[j]) &
      (i < j & j < r.readyq_n -> r.readyq[i] != r.readyq[j])
    endforall
  endforall;

-- counting

invariant "every open frame is in the deframer or a job"
  r.open_frames = (r.dfr_mode = D_IDLE ? 0 : 1) +
    ((r.eng = E_HASH | r.eng = E_DECRYPT | r.eng = E_DONE) ? 1 : 0) + r.jobq_n;

-- floor

-- the floor steps at tag pass, and the message counts as passed at job end
invariant "the floor is the installed floor or a message that passed under the current key"
  r.floor = r.inst_floor | (r.rx_key != 0 & r.passed[r.rx_key][r.floor]) |
  ((r.eng = E_DECRYPT | (r.eng = E_DONE & r.eng_ok)) & r.msg[r.eng_slot].key = r.rx_key &
   r.msg[r.eng_slot].seq = r.floor);

invariant "every message that passed under the current key lies at or below the floor"
  r.rx_key = 0 | forall q: seq_t do r.passed[r.rx_key][q] -> q <= r.floor endforall;

-- progress

liveness "a free slot can always be had"
  exists s: slot_t do r.st[s] = S_FREE endexists;

liveness "a pending key load is installed"
  !r.ld_pend;

cover "a copy of a message lost by its FCS refused while a later job waits" r.dr21;
cover "a frame closes in the cycle of a key install" r.close_install;
cover "zeroize in the cycle of a tag pass" r.zero_pass;
