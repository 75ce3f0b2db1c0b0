-- Staggered lockstep, epoch control and recovery of Doric-DCLS, one rule per clock cycle

const
  TagMod:    16;    -- retire tags wrap
  EpochLen:  3;
  SbDepth:   2;
  DivCycles: 2;     -- cycles a divide holds EX before it retires
  Stagger:   2;
  Faults:    3;
  RetryMax:  2;
  RollbackMax: 2;   -- rollbacks to one checkpoint; the next rollback-class error resets
  Bound:     40;    -- cycles from an error to a commit or escalation
  Idle:      45;    -- cycles without a commit

type
  tag_t:   0..TagMod-1;
  kind_t:  enum { K_STORE, K_DIV, K_ALU };
  fault_t: enum { F_NONE, F_FLAG_MAIN, F_FLAG_CHECKER, F_CTRL, F_DIV_CHECKER };
  core_state_t: enum { C_RUN, C_FLUSHED };

  -- what the fabric drives into a core; the checker gets it two cycles late
  core_in_t: record
    stall:   boolean;
    flush:   boolean;
    restore: boolean;
    restart: boolean;
  end;

  retire_t: record
    valid: boolean;
    tag:   tag_t;
    flag:  boolean;
    bad:   boolean;
  end;

  core_t: record
    st:   core_state_t;
    tag:  tag_t;          -- tag of the next instruction
    div:  0..DivCycles;   -- divide cycles spent
    hold: boolean;        -- restored, waiting for restart
  end;

  rcv_state_t: enum { R_IDLE, R_WAIT, R_RESTORE, R_HOLD1, R_HOLD2, R_STOPPED };

  sb_entry_t: record
    valid: boolean;
    tag: tag_t;
    released: boolean;
  end;

var
  main: core_t;
  chk: core_t;
  delay: array [0..Stagger-1] of core_in_t;
  m_out: array [0..Stagger-1] of retire_t;   -- main retires on their way to the compare
  restore_tag: tag_t;                         -- restore data, held still for the checker

  -- comparator, registered
  vret: retire_t;
  flag_ev: retire_t;
  sup_valid: boolean;
  sup_tag: tag_t;
  halted: boolean;
  mismatch_q: boolean;          -- mismatch event, latched until the rollback starts

  -- epoch unit
  open_start: tag_t;
  open_count: 0..EpochLen;
  closed_valid: boolean;
  closed_last: tag_t;
  close_pending: boolean;
  committed: tag_t;
  verified: tag_t;
  sb: array [0..SbDepth-1] of sb_entry_t;

  -- recovery
  rcv: rcv_state_t;
  rollback: boolean;
  flag_tag: tag_t;
  count_tag: tag_t;
  flag_count: 0..RetryMax+1;
  restore_src: tag_t;
  rb_count: 0..RollbackMax;      -- safety manager: rollbacks since the last commit outside one

  chk_reset: 0..Stagger;         -- the checker leaves reset two cycles after the main core
  faults: 0..Faults;
  err_age: 0..Bound;
  err_open: boolean;
  idle: 0..Idle;

function kind(t: tag_t): kind_t;
begin
  switch t % 4
  case 0, 1: return K_STORE;
  case 2: return K_DIV;
  else return K_ALU;
  endswitch;
end;

-- wrapping order of two tags in flight
function older(a: tag_t; b: tag_t): boolean;
begin
  return ((b - a + TagMod) % TagMod) != 0 & ((b - a + TagMod) % TagMod) < TagMod / 2;
end;

function next(t: tag_t): tag_t;
begin
  return (t + 1) % TagMod;
end;

function prev(t: tag_t): tag_t;
begin
  return (t + TagMod - 1) % TagMod;
end;

function sb_count(): 0..SbDepth;
var n: 0..SbDepth;
begin
  n := 0;
  for i: 0..SbDepth-1 do
    if sb[i].valid then n := n + 1; endif;
  end;
  return n;
end;

procedure clear_core(var c: core_t; t: tag_t);
begin
  c.st := C_RUN;
  c.tag := t;
  c.div := 0;
  c.hold := false;
end;

procedure reset_all();
begin
  clear_core(main, 0);
  clear_core(chk, 0);
  chk_reset := Stagger;
  for i: 0..Stagger-1 do
    delay[i].stall := false; delay[i].flush := false;
    delay[i].restore := false; delay[i].restart := false;
    m_out[i].valid := false; undefine m_out[i].tag; undefine m_out[i].flag; undefine m_out[i].bad;
  end;
  undefine restore_tag;
  vret.valid := false; undefine vret.tag; undefine vret.flag; undefine vret.bad;
  flag_ev := vret;
  sup_valid := false; undefine sup_tag;
  halted := false;
  mismatch_q := false;
  open_start := 0; open_count := 0;
  closed_valid := false; undefine closed_last;
  close_pending := false;
  committed := TagMod - 1;
  verified := TagMod - 1;
  for i: 0..SbDepth-1 do
    sb[i].valid := false; undefine sb[i].tag; undefine sb[i].released;
  end;
  rcv := R_IDLE; rollback := false;
  undefine flag_tag; undefine count_tag; flag_count := 0;
  rb_count := 0;
  undefine restore_src;
  faults := 0;
  err_age := 0; err_open := false;
  idle := 0;
end;

startstate
begin
  reset_all();
end;

-- one core for one cycle; returns its retire
procedure step_core(var c: core_t; inp: core_in_t; f: fault_t; is_main: boolean; var r: retire_t);
begin
  r.valid := false; undefine r.tag; undefine r.flag; undefine r.bad;
  if inp.flush then
    c.st := C_FLUSHED;
    c.div := 0;
    return;
  endif;
  if inp.restore then
    assert c.st = C_FLUSHED "restore of a running core";
    c.tag := restore_tag;
    c.hold := true;
    return;
  endif;
  if inp.restart then
    assert c.hold "restart without restore";
    c.st := C_RUN;
    c.hold := false;
    return;
  endif;
  if c.st != C_RUN | inp.stall then return; endif;

  if kind(c.tag) = K_DIV & c.div < DivCycles then
    -- an upset in the checker's divider iteration count
    if f = F_DIV_CHECKER & !is_main then
      c.div := DivCycles;
    else
      c.div := c.div + 1;
    endif;
    return;
  endif;
  c.div := 0;
  r.valid := true;
  r.tag := c.tag;
  r.flag := (f = F_FLAG_MAIN & is_main) | (f = F_FLAG_CHECKER & !is_main);
  r.bad := f = F_CTRL & !is_main;
  c.tag := next(c.tag);
end;

procedure commit_closed();
begin
  committed := closed_last;
  closed_valid := false;
  for i: 0..SbDepth-1 do
    if sb[i].valid & !older(committed, sb[i].tag) then sb[i].released := true; endif;
  end;
  if close_pending then
    close_pending := false;
    if open_count > 0 then
      closed_valid := true;
      closed_last := (open_start + open_count - 1) % TagMod;
      open_start := next(closed_last);
      open_count := 0;
    endif;
  endif;
  idle := 0;
  if rcv = R_IDLE | !rollback then rb_count := 0; endif;
  if rcv = R_IDLE then err_open := false; err_age := 0; endif;
end;

-- the budget is spent: core reset and reboot, with the upsets planted so far still counted
procedure core_reset();
var planted: 0..Faults;
begin
  planted := faults;
  reset_all();
  faults := planted;
end;

ruleset f: fault_t do
  rule "clock"
    (f = F_NONE | faults < Faults) & rcv != R_STOPPED
  ==>
  var m_in: core_in_t; c_in: core_in_t; mr: retire_t; cr: retire_t; md: retire_t;
      n_vret: retire_t; n_flag: retire_t; mismatch: boolean; drained: boolean;
      escalate: boolean;
  begin
    -- a rollback-class error with the budget spent resets the core complex
    escalate := rcv = R_IDLE & rb_count = RollbackMax &
                (mismatch_q | (flag_ev.valid & flag_count > 0 & flag_ev.tag = count_tag &
                               flag_count = RetryMax));
    if escalate then
      core_reset();
      return;
    endif;

    if f != F_NONE then faults := faults + 1; endif;

    -- fabric inputs of this cycle, from registered state
    m_in.stall := close_pending | (kind(main.tag) = K_STORE & sb_count() = SbDepth);
    m_in.flush := false; m_in.restore := false; m_in.restart := false;

    -- recovery sequencer
    switch rcv
    case R_IDLE:
      if mismatch_q then
        mismatch_q := false;
        rollback := true;
        rb_count := rb_count + 1;
        m_in.flush := true;
        rcv := R_WAIT;
      elsif flag_ev.valid then
        if flag_count > 0 & flag_ev.tag = count_tag then
          flag_count := flag_count + 1;
        else
          count_tag := flag_ev.tag;
          flag_count := 1;
        endif;
        flag_tag := flag_ev.tag;
        rollback := flag_count > RetryMax;
        if rollback then rb_count := rb_count + 1; endif;
        m_in.flush := true;
        rcv := R_WAIT;
        err_open := true;
      endif;
    case R_WAIT:
      -- a rollback request during a retry wins; one during a rollback stays pending until
      -- the rollback is over
      if mismatch_q & !rollback then
        if rb_count = RollbackMax then
          core_reset();
          return;
        endif;
        mismatch_q := false;
        rollback := true;
        rb_count := rb_count + 1;
      endif;
      -- the checker can flag an older instruction after the main core's flag
      if flag_ev.valid & !rollback then
        if older(flag_ev.tag, flag_tag) then flag_tag := flag_ev.tag; endif;
      endif;
      -- the checker gets the flush two cycles late, so its older retires still arrive
      if rollback then
        if !delay[0].flush & !delay[1].flush then rcv := R_RESTORE; endif;
      elsif verified = prev(flag_tag) & !delay[0].flush & !delay[1].flush then
        rcv := R_RESTORE;
      endif;
    case R_RESTORE:
      m_in.restore := true;
      if rollback then restore_tag := next(committed); else restore_tag := flag_tag; endif;
      rcv := R_HOLD1;
    case R_HOLD1:
      m_in.restart := true;
      rcv := R_HOLD2;
    case R_HOLD2:
      rcv := R_IDLE;
    endswitch;

    -- epoch rewind in the restore cycle
    if m_in.restore then
      close_pending := false;
      open_start := restore_tag;
      open_count := 0;
      if rollback then
        closed_valid := false;
        verified := committed;
      elsif closed_valid & !older(closed_last, restore_tag) then
        if restore_tag = next(committed) then
          closed_valid := false;
        else
          -- the verified rest of the closed epoch commits at once
          closed_last := prev(restore_tag);
          commit_closed();
        endif;
      endif;
      for i: 0..SbDepth-1 do
        if sb[i].valid & !older(sb[i].tag, restore_tag) then
          assert !sb[i].released "squashing a released store";
          sb[i].valid := false; undefine sb[i].tag; undefine sb[i].released;
        endif;
      end;
      if rollback then
        flag_count := 0;
        -- the restored state is exactly the checkpoint: nothing younger survives
        for i: 0..SbDepth-1 do
          assert !sb[i].valid | sb[i].released "unverified store survives the rollback";
        end;
        assert verified = committed & !closed_valid "epoch state differs from the checkpoint";
      endif;
    endif;

    -- cores: the checker runs on the inputs of two cycles ago
    c_in := delay[Stagger-1];
    for i := Stagger-1 to 1 by -1 do delay[i] := delay[i-1]; end;
    delay[0] := m_in;
    step_core(main, m_in, f, true, mr);
    if chk_reset > 0 then
      chk_reset := chk_reset - 1;
      cr.valid := false; undefine cr.tag; undefine cr.flag; undefine cr.bad;
    else
      step_core(chk, c_in, f, false, cr);
    endif;

    -- comparator: main retire two cycles late against the checker's
    md := m_out[Stagger-1];
    for i := Stagger-1 to 1 by -1 do m_out[i] := m_out[i-1]; end;
    m_out[0] := mr;
    n_vret.valid := false; undefine n_vret.tag; undefine n_vret.flag; undefine n_vret.bad;
    n_flag := n_vret;
    mismatch := false;

    -- compares resume at the main core's restart, before this cycle's flags are taken;
    -- the checker is still flushed then, so nothing stale reaches the compare
    if m_in.restart then
      sup_valid := false;
      undefine sup_tag;
      halted := false;
    endif;

    -- the main core's own flag is reported without the delay
    if mr.valid & mr.flag & !halted & (!sup_valid | older(mr.tag, sup_tag)) then
      n_flag := mr;
      sup_valid := true;
      sup_tag := mr.tag;
    endif;
    if cr.valid & cr.flag & !halted & (!sup_valid | older(cr.tag, sup_tag)) then
      n_flag := cr;
      sup_valid := true;
      sup_tag := cr.tag;
    endif;
    if !halted & (md.valid | cr.valid) then
      if md.valid & cr.valid & md.tag = cr.tag & sup_valid & !older(cr.tag, sup_tag) then
        -- compares stop from the flagged tag
      elsif md.valid & cr.valid & md.tag = cr.tag & !md.flag & !cr.flag & !cr.bad then
        n_vret := cr;
      elsif md.valid & cr.valid & md.tag = cr.tag & (md.flag | cr.flag) then
        n_flag := cr;
        n_flag.flag := true;
        sup_valid := true;
        sup_tag := cr.tag;
      elsif sup_valid & ((md.valid & !older(md.tag, sup_tag)) | (cr.valid & !older(cr.tag, sup_tag))) then
      else
        mismatch := true;
      endif;
    endif;
    if mismatch then
      halted := true;
      err_open := true;
    endif;

    -- epoch unit: count the main retire, close, commit on the verified stream
    if mr.valid then
      if kind(mr.tag) = K_STORE then
        assert sb_count() < SbDepth "store buffer overflow";
        for i: 0..SbDepth-1 do
          if !sb[i].valid & mr.valid then
            sb[i].valid := true; sb[i].tag := mr.tag; sb[i].released := false;
            mr.valid := false;
          endif;
        end;
      endif;
      open_count := open_count + 1;
      if open_count = EpochLen | sb_count() = SbDepth then
        if closed_valid then
          close_pending := true;
        else
          closed_valid := true;
          closed_last := (open_start + open_count - 1) % TagMod;
          open_start := next(closed_last);
          open_count := 0;
        endif;
      endif;
    endif;
    if vret.valid then
      assert vret.tag = next(verified) "verified stream lost or duplicated an instruction";
      verified := vret.tag;
      if flag_count > 0 & vret.tag = count_tag then flag_count := 0; endif;
      if closed_valid & closed_last = vret.tag then commit_closed(); endif;
    endif;

    -- drain one released store
    drained := false;
    for i: 0..SbDepth-1 do
      if !drained & sb[i].valid then
        if sb[i].released then
          assert !older(committed, sb[i].tag) "store leaves from an unverified epoch";
          sb[i].valid := false; undefine sb[i].tag; undefine sb[i].released;
        endif;
        drained := true;
      endif;
    end;

    vret := n_vret;
    flag_ev := n_flag;
    if mismatch then mismatch_q := true; endif;

    if err_open then
      assert err_age < Bound "error neither progressed nor escalated within the bound";
      err_age := err_age + 1;
    endif;
    assert idle < Idle "no commit for too long";
    idle := idle + 1;
  end;
endruleset;
