-- Retry, rollback and escalation protocol of Doric-DCLS, message level

const
  NumSlots:   4;    -- device store, device load, divide, memory store
  EpochLen:   2;
  SbDepth:    2;
  LogDepth:   2;
  QueueDepth: 3;
  MaxTag:     20;
  Rises:      2;    -- rises of the tick source
  SafetyEvents: 1;  -- safety events other than residue flags, with transient upsets
  StuckEvents: 2;   -- the same with the stuck divider
  Faults:     2;    -- transient upsets per run
  RetryMax:   2;    -- the third flag on one instruction is a hard fault
  RollbackMax: 2;   -- rollbacks to one checkpoint; the next rollback-class error fails
  Bound:      90;   -- protocol steps from an error to progress or escalation
  IrqMask:    true; -- no interrupt during a retry count or while the rollback budget is in use

type
  slot_t:  0..NumSlots;
  tag_t:   0..MaxTag;
  ptag_t:  -1..MaxTag;
  val_t:   0..7;
  addr_t:  enum { ADDR_DEV, ADDR_VIC };
  kind_t:  enum { K_DSTORE, K_DLOAD, K_DIV, K_MSTORE, K_IRQ, K_HLOAD, K_SIRQ, K_WFI };
  fault_t: enum { F_NONE, F_FLAG_MAIN, F_FLAG_CHECKER, F_CTRL };

  arch_t: record
    pc:      slot_t;
    data:    val_t;       -- sum of the values read from devices
    irqs:    0..2*Rises;  -- odd: an entry retired, its handler read not done; even: handlers done
    next:    tag_t;       -- tag of the next instruction
    corrupt: boolean;     -- a control upset has touched this state
  end;

  msg_kind_t: enum { M_RETIRE, M_FLAG, M_ERR, M_ROLLBACK, M_FLUSH, M_RESTORE,
                     M_RESTART, M_LOADREQ, M_LOADRSP };
  err_t: enum { E_LOCKSTEP, E_RETRY_LIMIT, E_VCOPY, E_CKPT_RESTORE, E_REPLAY };

  msg_t: record
    kind:     msg_kind_t;
    tag:      tag_t;
    gen:      0..1;       -- restore generation of the core pair
    flag:     boolean;
    bad:      boolean;
    after:    arch_t;
    cls:      kind_t;
    addr:     addr_t;
    value:    val_t;
    err:      err_t;
    rollback: boolean;
  end;

  unit_t: enum { U_LS, U_EPU, U_RCV, U_CORE, U_SM };
  queue_t: record
    n: 0..QueueDepth;
    m: array [0..QueueDepth-1] of msg_t;
  end;

  core_state_t: enum { C_RUN, C_LOADW, C_FLUSHED, C_RESTORED };
  rcv_state_t:  enum { R_IDLE, R_RETRY, R_ROLLBACK, R_HELD };
  sm_state_t:   enum { S_RUN, S_ROLLBACK, S_SAFE };

  sb_entry_t: record
    tag: tag_t;
    slot: slot_t;
    dev: boolean;
    corrupt: boolean;
  end;
  log_entry_t: record
    tag: tag_t;
    addr: addr_t;
    value: val_t;
  end;

var
  q: array [unit_t] of queue_t;

  -- core pair
  core: core_state_t;
  arch: arch_t;
  gen: 0..1;
  serial_wait: boolean;         -- a serializing instruction waits for its verification
  asleep: boolean;              -- in wfi, until an interrupt is presented or a flush
  load_tag: tag_t;
  load_irq: boolean;
  stuck: boolean;               -- permanent fault on the divide
  faults: 0..Faults;

  -- lockstep
  ls_gen: 0..1;
  ls_halted: boolean;
  ls_flag: ptag_t;

  -- epoch unit
  open_start: tag_t;
  open_count: 0..EpochLen;
  closed_last: ptag_t;
  close_pending: boolean;       -- a close waits for the older epoch's commit
  verified: ptag_t;
  committed: ptag_t;
  sb: array [0..SbDepth-1] of sb_entry_t;
  sb_n: 0..SbDepth;
  sb_released: 0..SbDepth;
  log: array [0..LogDepth-1] of log_entry_t;
  log_n: 0..LogDepth;
  replay: 0..LogDepth;
  pend_valid: boolean;
  pend_tag: tag_t;
  pend_addr: addr_t;

  -- checkpoint and recovery
  vcopy: arch_t;
  vcopy_bad: boolean;           -- an entry of the verified copy fails its parity
  vcopy_hold: boolean;          -- commits held until the rollback reloads the copy
  ckpt: arch_t;
  ckpt_valid: boolean;
  ckpt_bad: boolean;
  rcv: rcv_state_t;
  flag_tag: tag_t;
  flag_count: 0..RetryMax+1;
  count_tag: ptag_t;

  -- outside world
  vic_pending: boolean;
  vic_unconfirmed: boolean;     -- entry verified, not yet covered by a commit
  vic_redo: boolean;            -- entry undone by a rollback, not yet acknowledged again
  vic_again: boolean;           -- a rise while an entry was outstanding
  vic_entry: tag_t;
  entry_open: boolean;          -- epoch unit: verified entry not yet released, logged reads wait
  entry_tag: tag_t;
  rises: 0..Rises;
  first_acked: boolean;         -- the first entry was verified once, so a rise now is a new one
  rebooted: boolean;
  sirq: boolean;                -- safety source: a sticky bit with its IRQ_ENABLE bit
  sirq_unconfirmed: boolean;    -- safety entry verified, the handler's clear not yet final
  sirq_entry: tag_t;
  safety_events: 0..StuckEvents;  -- other safety events still to come
  pops: array [addr_t] of 0..3;
  drained_last: -1..NumSlots;

  -- safety manager and the step bound
  sm: sm_state_t;
  rb_count: 0..RollbackMax;     -- rollbacks since the last commit outside a rollback
  rb_pending: boolean;          -- a rollback-class error arrived during a rollback
  reboot_window: boolean;       -- independent of the rollback state
  sm_commit: boolean;           -- a commit the ladder has not taken yet
  rung_flags: 0..RetryMax+2;    -- stuck divider: flags since the last rollback request or reset
  rung_rollbacks: 0..RollbackMax+1;  -- stuck divider: rollbacks since the last core reset
  steps: 0..Bound;
  pending_err: boolean;

------------------------------------------------------------------------------
-- common functions

function slot_kind(s: slot_t): kind_t;
begin
  switch s
  case 0: return K_DSTORE;
  case 1: return K_DLOAD;
  case 2: return K_DIV;
  else return K_MSTORE;
  endswitch;
end;

procedure tick();
begin
  if pending_err then
    assert steps < Bound "error neither progressed nor escalated within the bound";
    steps := steps + 1;
  endif;
end;

procedure send(u: unit_t; m: msg_t);
begin
  assert q[u].n < QueueDepth "queue overflow";
  q[u].m[q[u].n] := m;
  q[u].n := q[u].n + 1;
end;

procedure pop(u: unit_t);
begin
  for i: 0..QueueDepth-2 do
    q[u].m[i] := q[u].m[i+1];
  end;
  undefine q[u].m[QueueDepth-1];
  q[u].n := q[u].n - 1;
end;

procedure simple(u: unit_t; k: msg_kind_t);
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  send(u, m);
end;

procedure error_event(e: err_t);
var m: msg_t;
begin
  undefine m;
  m.kind := M_ERR;
  m.err := e;
  send(U_SM, m);
  if !pending_err then
    pending_err := true;
    steps := 0;
  endif;
end;

function all_verified(): boolean;
begin
  return verified + 1 = arch.next;
end;

function queued(u: unit_t; k: msg_kind_t): 0..QueueDepth;
var n: 0..QueueDepth;
begin
  n := 0;
  for i: 0..QueueDepth-1 do
    if i < q[u].n then
      if q[u].m[i].kind = k then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function older_dev_store(): boolean;
begin
  for i: 0..SbDepth-1 do
    if i < sb_n then
      if sb[i].dev then return true; endif;
    endif;
  end;
  return false;
end;

procedure drop_device_load();
begin
  pend_valid := false;
  undefine pend_tag;
  undefine pend_addr;
end;

function loads_idle(): boolean;
begin
  return queued(U_CORE, M_LOADRSP) = 0 & queued(U_EPU, M_LOADREQ) = 0 & !pend_valid;
end;

-- the VIC's request to the core is forced low for every source
function irq_masked(): boolean;
begin
  return replay < log_n | (IrqMask & (count_tag != -1 | rb_count > 0));
end;

function tick_presented(): boolean;
begin
  return vic_pending & arch.irqs % 2 = 0 & arch.irqs < 2 * Rises & !irq_masked();
end;

-- the handlers run with interrupts off, and the safety handler is folded into its entry
function safety_presented(): boolean;
begin
  return sirq & arch.irqs % 2 = 0 & !irq_masked();
end;

-- close at the last retired instruction; a third unverified epoch is never opened
procedure close_epoch();
begin
  assert closed_last = -1 "third unverified epoch";
  if open_count > 0 then
    closed_last := open_start + open_count - 1;
    open_start := closed_last + 1;
    open_count := 0;
  endif;
end;

procedure commit_if_done();
var keep: 0..LogDepth; freed: 0..LogDepth;
begin
  -- A commit due over a bad copy is held, and the hold lasts until the reload. It is reported
  -- once, and not while a rollback runs, whose reload repairs the copy anyway.
  if closed_last != -1 & verified >= closed_last & (vcopy_bad | vcopy_hold) then
    if !vcopy_hold then
      vcopy_hold := true;
      if rcv != R_ROLLBACK then error_event(E_VCOPY); endif;
    endif;
  elsif closed_last != -1 & verified >= closed_last then
    assert vcopy.next = closed_last + 1 "commit capture out of step with the verified copy";
    assert !vcopy.corrupt "corrupted state reaches the checkpoint";
    committed := closed_last;
    -- a commit covers every verified instruction, so a verified entry is final with it
    if entry_open then
      assert entry_tag <= committed "commit leaves a verified interrupt entry uncovered";
      entry_open := false;
      undefine entry_tag;
    endif;
    if vic_unconfirmed then
      if vic_entry <= committed then
        vic_unconfirmed := false;
        undefine vic_entry;
        if vic_again then
          vic_again := false;
          vic_pending := true;
        endif;
      endif;
    endif;
    if sirq_unconfirmed then
      if sirq_entry <= committed then
        sirq_unconfirmed := false;
        undefine sirq_entry;
      endif;
    endif;
    ckpt := vcopy;
    ckpt_valid := true;
    ckpt_bad := false;
    closed_last := -1;
    if close_pending then
      close_pending := false;
      close_epoch();
    endif;

    -- release stores, free log entries
    sb_released := 0;
    for i: 0..SbDepth-1 do
      if i < sb_n then
        if sb[i].tag <= committed then sb_released := sb_released + 1; endif;
      endif;
    end;
    keep := 0;
    freed := 0;
    for i: 0..LogDepth-1 do
      if i < log_n then
        if log[i].tag > committed then
          log[keep] := log[i];
          keep := keep + 1;
        else
          assert i < replay "freeing an entry still to be replayed";
          freed := freed + 1;
        endif;
      endif;
    end;
    replay := replay - freed;
    for i: 0..LogDepth-1 do
      if i >= keep then undefine log[i]; endif;
    end;
    log_n := keep;

    if rb_count > 0 then sm_commit := true; endif;
    if rcv = R_IDLE & !reboot_window then
      pending_err := false;
      steps := 0;
    endif;
  endif;
end;

procedure core_reset();
begin
  for u: unit_t do
    q[u].n := 0;
    undefine q[u].m;
  end;
  core := C_RUN;
  arch.pc := 0; arch.data := 0; arch.irqs := 0; arch.next := 0; arch.corrupt := false;
  rebooted := true;
  gen := 0; serial_wait := false; asleep := false;
  undefine load_tag; load_irq := false;
  ls_gen := 0; ls_halted := false; ls_flag := -1;
  open_start := 0; open_count := 0; closed_last := -1; close_pending := false;
  verified := -1; committed := -1;
  undefine sb; sb_n := 0; sb_released := 0;
  undefine log; log_n := 0; replay := 0;
  pend_valid := false; undefine pend_tag; undefine pend_addr;
  vcopy := arch; vcopy_bad := false; vcopy_hold := false;
  undefine ckpt; ckpt_valid := false; ckpt_bad := false;
  rcv := R_IDLE;
  undefine flag_tag; flag_count := 0; count_tag := -1;
  pops[ADDR_DEV] := 0; pops[ADDR_VIC] := 0;
  drained_last := -1;
  -- the VIC is not reset, and the next release makes an unconfirmed entry final
  if vic_unconfirmed & vic_again then
    vic_again := false;
    vic_pending := true;
  endif;
  vic_unconfirmed := false;
  undefine vic_entry;
  entry_open := false;
  undefine entry_tag;
  -- the handler's clear of the sticky bit was never released
  if sirq_unconfirmed then sirq := true; endif;
  sirq_unconfirmed := false;
  undefine sirq_entry;
  rung_flags := 0;
  rung_rollbacks := 0;
end;

procedure power_on(permanent: boolean);
begin
  undefine q; undefine arch; undefine vcopy; undefine ckpt;
  vic_unconfirmed := false;
  vic_again := false;
  sirq := false;
  sirq_unconfirmed := false;
  core_reset();
  pending_err := false;
  steps := 0;
  stuck := permanent;
  faults := 0;
  vic_pending := false;
  vic_unconfirmed := false;
  vic_redo := false;
  vic_again := false;
  undefine vic_entry;
  rises := 0;
  first_acked := false;
  if permanent then safety_events := StuckEvents; else safety_events := SafetyEvents; endif;
  rebooted := false;
  sm := S_RUN;
  rb_count := 0;
  rb_pending := false;
  reboot_window := false;
  sm_commit := false;
end;

startstate "transient upsets"
begin
  power_on(false);
end;

startstate "stuck divider"
begin
  power_on(true);
  faults := Faults;
end;

------------------------------------------------------------------------------
-- core pair

function fault_ok(f: fault_t): boolean;
begin
  return f = F_NONE | faults < Faults;
end;

function serializing(k: kind_t): boolean;
begin
  return k = K_IRQ | k = K_SIRQ | k = K_WFI;
end;

procedure retire(k: kind_t; f: fault_t);
var m: msg_t; flag_main: boolean;
begin
  undefine m;
  m.kind := M_RETIRE;
  m.tag := arch.next;
  m.gen := gen;
  m.cls := k;
  flag_main := f = F_FLAG_MAIN | (stuck & k = K_DIV);
  m.flag := flag_main | f = F_FLAG_CHECKER;
  m.bad := f = F_CTRL;
  if f != F_NONE then faults := faults + 1; endif;

  -- a flagged result is not written back; the other core's flag does not stop the main core
  switch k
  case K_IRQ, K_HLOAD: arch.irqs := arch.irqs + 1;
  case K_SIRQ, K_WFI:
  else arch.pc := arch.pc + 1;
  endswitch;
  if flag_main then arch.data := 0; endif;
  if f = F_CTRL then arch.corrupt := true; endif;
  arch.next := arch.next + 1;
  m.after := arch;
  send(U_LS, m);

  -- epoch accounting sees every main-core retire, flagged or not
  open_count := open_count + 1;
  if open_count = EpochLen | serializing(k) | sb_n = SbDepth |
     log_n = LogDepth then
    if closed_last = -1 then close_epoch(); else close_pending := true; endif;
  endif;
  if serializing(k) then serial_wait := true; endif;
end;

-- the core stalls while a closed epoch and a full open epoch are both unverified
function issue_ok(): boolean;
begin
  -- the comparator lags by a fixed depth, modelled by its queue
  return sm != S_SAFE & core = C_RUN & q[U_CORE].n = 0 & q[U_LS].n < QueueDepth &
         !close_pending & (!serial_wait | all_verified());
end;

function next_kind(): kind_t;
begin
  if arch.irqs % 2 = 1 then return K_HLOAD; endif;
  return slot_kind(arch.pc);
end;

-- stores wait for a free entry; load faults are planted at the load's retire
function slot_ready(f: fault_t): boolean;
begin
  switch next_kind()
  case K_DSTORE, K_MSTORE: return sb_n < SbDepth;
  case K_DLOAD, K_HLOAD: return f = F_NONE;
  else return true;
  endswitch;
end;

ruleset f: fault_t do
  rule "core executes"
    issue_ok() & (arch.pc < NumSlots | arch.irqs % 2 = 1) & fault_ok(f) & slot_ready(f) &
    !tick_presented() & !safety_presented()
  ==>
  var m: msg_t; k: kind_t;
  begin
    serial_wait := false;
    if arch.irqs % 2 = 1 then k := K_HLOAD; else k := slot_kind(arch.pc); endif;
    switch k
    case K_DSTORE, K_MSTORE:
      -- the store buffer takes the store in its issue cycle
      if sb_n < SbDepth then
        sb[sb_n].tag := arch.next;
        sb[sb_n].slot := arch.pc;
        sb[sb_n].dev := k = K_DSTORE;
        sb[sb_n].corrupt := arch.corrupt;
        sb_n := sb_n + 1;
        retire(k, f);
      endif;
    case K_DLOAD, K_HLOAD:
      if f = F_NONE then
        undefine m;
        m.kind := M_LOADREQ;
        m.tag := arch.next;
        if k = K_HLOAD then m.addr := ADDR_VIC; else m.addr := ADDR_DEV; endif;
        send(U_EPU, m);
        load_tag := arch.next;
        load_irq := k = K_HLOAD;
        core := C_LOADW;
      endif;
    case K_DIV:
      retire(k, f);
    endswitch;
    tick();
  end;
endruleset;

-- the idle loop: wfi is serializing and ends its epoch, and a restart resumes behind it
ruleset f: fault_t do
  rule "core executes wfi"
    issue_ok() & arch.pc = NumSlots & arch.irqs % 2 = 0 & !asleep & all_verified() &
    fault_ok(f) & !tick_presented() & !safety_presented()
  ==>
  begin
    retire(K_WFI, f);
    asleep := true;
    tick();
  end;
endruleset;

ruleset f: fault_t do
  rule "core takes the interrupt"
    issue_ok() & tick_presented() & all_verified() & fault_ok(f)
  ==>
  begin
    retire(K_IRQ, f);
    asleep := false;
    tick();
  end;
endruleset;

ruleset f: fault_t do
  rule "core takes the safety interrupt"
    issue_ok() & safety_presented() & all_verified() & fault_ok(f)
  ==>
  begin
    retire(K_SIRQ, f);
    asleep := false;
    tick();
  end;
endruleset;

-- The second rise comes once the first entry has been verified, so without faults the two are
-- never merged. A rise while an entry is outstanding is held apart in the again bit.
rule "interrupt source fires"
  rises < Rises & (rises = 0 | first_acked) & sm != S_SAFE
==>
begin
  rises := rises + 1;
  if vic_unconfirmed | vic_redo then
    vic_again := true;
  else
    vic_pending := true;
  endif;
  tick();
end;

-- another safety event whose sticky bit raises the interrupt
rule "safety source fires"
  safety_events > 0 & !sirq & sm != S_SAFE
==>
begin
  safety_events := safety_events - 1;
  sirq := true;
  tick();
end;

ruleset f: fault_t do
  rule "core receives"
    q[U_CORE].n > 0 & fault_ok(f) & q[U_LS].n < QueueDepth
  ==>
  var m: msg_t;
  begin
    m := q[U_CORE].m[0];
    pop(U_CORE);
    switch m.kind
    case M_LOADRSP:
      if core = C_LOADW & m.tag = load_tag then
        core := C_RUN;
        arch.data := (arch.data + m.value) % 8;
        if load_irq then retire(K_HLOAD, f); else retire(K_DLOAD, f); endif;
        undefine load_tag;
        load_irq := false;
      elsif core = C_FLUSHED then
        -- a response to a flushed load is dropped
      else
        error "load response the core does not expect";
      endif;
    case M_FLUSH:
      if core = C_RESTORED then error "flush between restore and restart"; endif;
      core := C_FLUSHED;
      serial_wait := false;
      asleep := false;
      undefine load_tag;
      load_irq := false;
      -- the core's kill also voids a device load the epoch unit still holds
      drop_device_load();
    case M_RESTORE:
      if core != C_FLUSHED then error "restore without a flush"; endif;
      core := C_RESTORED;
      arch := m.after;
    case M_RESTART:
      if core != C_RESTORED then error "restart without a restore"; endif;
      core := C_RUN;
      gen := 1 - gen;
    else
      error "core: unexpected message";
    endswitch;
    tick();
  end;
endruleset;

------------------------------------------------------------------------------
-- lockstep comparator and verified stream

rule "lockstep receives"
  q[U_LS].n > 0
==>
var m: msg_t; f: msg_t;
begin
  m := q[U_LS].m[0];
  pop(U_LS);
  if m.kind != M_RETIRE then error "lockstep: unexpected message"; endif;
  if m.gen != ls_gen | ls_halted then
    -- compares stop from a flag or mismatch until both cores restart
  elsif ls_flag != -1 & m.tag >= ls_flag then
  elsif m.flag then
    ls_flag := m.tag;
    undefine f;
    f.kind := M_FLAG;
    f.tag := m.tag;
    f.gen := m.gen;
    send(U_RCV, f);
  elsif m.bad then
    ls_halted := true;
    error_event(E_LOCKSTEP);
  else
    assert m.tag = verified + 1 "verified out of order";
    verified := m.tag;
    vcopy := m.after;
    if m.tag = count_tag then
      count_tag := -1;
      flag_count := 0;
    endif;
    -- the VIC acknowledges a verified interrupt entry only, and the entry becomes final at the
    -- commit that covers it
    if m.cls = K_IRQ then
      vic_pending := false;
      vic_redo := false;
      first_acked := true;
      vic_unconfirmed := true;
      vic_entry := m.tag;
    endif;
    -- the handler clears the sticky bit, which is final once a commit covers the entry
    if m.cls = K_SIRQ then
      sirq := false;
      sirq_unconfirmed := true;
      sirq_entry := m.tag;
    endif;
    -- without a checkpoint no rollback can undo the entry
    if (m.cls = K_IRQ | m.cls = K_SIRQ) & ckpt_valid then
      entry_open := true;
      entry_tag := m.tag;
    endif;
    commit_if_done();
  endif;
  tick();
end;

------------------------------------------------------------------------------
-- epoch unit, store buffer and replay log

rule "epoch unit receives"
  q[U_EPU].n > 0
==>
var m: msg_t;
begin
  m := q[U_EPU].m[0];
  pop(U_EPU);
  switch m.kind
  case M_LOADREQ:
    if pend_valid then error "second device load in flight"; endif;
    -- a request from before the flush is void
    if core = C_LOADW then
      pend_valid := true;
      pend_tag := m.tag;
      pend_addr := m.addr;
    endif;
  else
    error "epoch unit: unexpected message";
  endswitch;
  tick();
end;

-- a device read waits until every older instruction has passed the comparator unflagged
rule "device load leaves the epoch unit"
  pend_valid & !older_dev_store() & (replay < log_n | log_n < LogDepth) &
  verified + 1 = pend_tag & !entry_open
==>
var m: msg_t;
begin
  undefine m;
  m.kind := M_LOADRSP;
  m.tag := pend_tag;
  if replay < log_n then
    if log[replay].addr != pend_addr | log[replay].tag != pend_tag then
      error_event(E_REPLAY);
      drop_device_load();
      return;
    endif;
    m.value := log[replay].value;
    replay := replay + 1;
  else
    assert pops[pend_addr] < 3 "device read too often";
    pops[pend_addr] := pops[pend_addr] + 1;
    m.value := pops[pend_addr];
    log[log_n].tag := pend_tag;
    log[log_n].addr := pend_addr;
    log[log_n].value := m.value;
    log_n := log_n + 1;
    replay := log_n;
  endif;
  drop_device_load();
  send(U_CORE, m);
  tick();
end;

-- an instruction that waits for a commit closes the open epoch
rule "epoch closes for a waiting device load"
  pend_valid & (older_dev_store() | log_n = LogDepth) & closed_last = -1 & open_count > 0
==>
begin
  close_epoch();
  commit_if_done();
  tick();
end;

rule "released store drains"
  sb_released > 0
==>
begin
  assert !sb[0].corrupt "corrupted store leaves the block";
  assert sb[0].tag <= committed "store leaves from an unverified epoch";
  assert sb[0].slot > drained_last "store lost, duplicated or out of order";
  drained_last := sb[0].slot;
  for i: 0..SbDepth-2 do
    sb[i] := sb[i+1];
  end;
  undefine sb[SbDepth-1];
  sb_n := sb_n - 1;
  sb_released := sb_released - 1;
  tick();
end;

------------------------------------------------------------------------------
-- retry, rollback and checkpoint

-- rewind of the epoch unit, in the same cycle as the restore
procedure rewind(t: tag_t; rollback: boolean);
var first: 0..LogDepth;
begin
  if rollback then
    assert t = committed + 1 "rollback to a tag other than the checkpoint";
    closed_last := -1;
    verified := committed;
    entry_open := false;
    undefine entry_tag;
    -- an undone entry is taken again
    if vic_unconfirmed then
      if vic_pending then vic_again := true; endif;
      vic_pending := true;
      vic_redo := true;
      vic_unconfirmed := false;
      undefine vic_entry;
    endif;
    if sirq_unconfirmed then
      sirq := true;
      sirq_unconfirmed := false;
      undefine sirq_entry;
    endif;
  elsif closed_last != -1 & t <= closed_last then
    -- the rest of a closed epoch is verified, so it commits at once
    if t = committed + 1 then closed_last := -1; else closed_last := t - 1; endif;
  endif;
  open_start := t;
  open_count := 0;
  close_pending := false;

  -- squash stores and point the replay at the first unverified entry
  for i: 0..SbDepth-1 do
    if i < sb_n then
      if sb[i].tag >= t then
        assert i >= sb_released "squashing a released store";
        undefine sb[i];
      endif;
    endif;
  end;
  while sb_n > 0 & isundefined(sb[sb_n-1].tag) do sb_n := sb_n - 1; end;
  first := log_n;
  for i: 0..LogDepth-1 do
    if i < log_n then
      if log[i].tag >= t & first = log_n then first := i; endif;
    endif;
  end;
  replay := first;
  commit_if_done();
end;


procedure restore(src: arch_t; rollback: boolean; t: tag_t);
var m: msg_t;
begin
  rewind(t, rollback);
  undefine m;
  m.kind := M_RESTORE;
  m.after := src;
  assert src.next = open_start "restored tag differs from the epoch unit";
  send(U_CORE, m);
  simple(U_CORE, M_RESTART);

  -- retires and flags still in flight predate the restore and are void
  q[U_LS].n := 0;
  undefine q[U_LS].m;
  while q[U_RCV].n > 0 & q[U_RCV].m[0].kind = M_FLAG do pop(U_RCV); end;
  ls_gen := 1 - ls_gen;
  ls_halted := false;
  ls_flag := -1;
end;

procedure flush();
begin
  simple(U_CORE, M_FLUSH);
end;

procedure request_rollback();
begin
  simple(U_RCV, M_ROLLBACK);
  rb_count := rb_count + 1;
  sm := S_ROLLBACK;
  rung_flags := 0;
  if stuck then rung_rollbacks := rung_rollbacks + 1; endif;
end;

-- rollback_done_i follows the restart within a few cycles, long before anything re-executed
-- can commit, so the ladder takes it with the restore
procedure rollback_done();
begin
  sm_commit := false;
  if rb_pending then
    rb_pending := false;
    request_rollback();
  else
    sm := S_RUN;
  endif;
end;

rule "recovery receives"
  q[U_RCV].n > 0
==>
var m: msg_t;
begin
  m := q[U_RCV].m[0];
  pop(U_RCV);
  switch m.kind
  case M_FLAG:
    if m.gen != ls_gen then
      -- a flag from before a restore is void
    elsif rcv = R_IDLE then
      -- ERR_RESIDUE sets its sticky bit, and IRQ_ENABLE is set for it
      sirq := true;
      if stuck & rung_flags <= RetryMax + 1 then rung_flags := rung_flags + 1; endif;
      if m.tag = count_tag then
        if flag_count <= RetryMax then flag_count := flag_count + 1; endif;
      else
        count_tag := m.tag;
        flag_count := 1;
      endif;
      if flag_count > RetryMax then
        error_event(E_RETRY_LIMIT);
        rcv := R_HELD;
      else
        flag_tag := m.tag;
        flush();
        rcv := R_RETRY;
      endif;
      if !pending_err then pending_err := true; steps := 0; endif;
    else
      sirq := true;
      if rcv = R_RETRY & m.tag < flag_tag then flag_tag := m.tag; endif;
    endif;
  case M_ROLLBACK:
    if !ckpt_valid then error "rollback requested without a checkpoint"; endif;
    if rcv != R_ROLLBACK then
      flush();
      rcv := R_ROLLBACK;
    endif;
  else
    error "recovery: unexpected message";
  endswitch;
  tick();
end;

rule "retry restores from the verified copy"
  rcv = R_RETRY & core = C_FLUSHED & verified + 1 = flag_tag & loads_idle() &
  q[U_CORE].n = 0 & q[U_EPU].n = 0
==>
begin
  if vcopy_bad then
    if !vcopy_hold then error_event(E_VCOPY); endif;
    vcopy_hold := true;
    rcv := R_HELD;
  else
    assert vcopy.next = flag_tag "verified copy is not at the flagged tag";
    restore(vcopy, false, flag_tag);
    rcv := R_IDLE;
    undefine flag_tag;
  endif;
  tick();
end;

rule "rollback restores from the checkpoint"
  rcv = R_ROLLBACK & core = C_FLUSHED & loads_idle() & q[U_CORE].n = 0 & q[U_EPU].n = 0
==>
begin
  if ckpt_bad then
    error_event(E_CKPT_RESTORE);
    rcv := R_HELD;
  else
    assert !ckpt.corrupt "rollback to a corrupted checkpoint";
    vcopy := ckpt;
    vcopy_bad := false;
    vcopy_hold := false;
    restore(ckpt, true, committed + 1);
    rcv := R_IDLE;
    undefine flag_tag;
    flag_count := 0;
    count_tag := -1;
    rollback_done();
  endif;
  tick();
end;

rule "verified copy upset"
  faults < Faults & !vcopy_bad & sm != S_SAFE
==>
begin
  faults := faults + 1;
  vcopy_bad := true;
  tick();
end;

rule "walker finds the verified copy upset"
  vcopy_bad & !vcopy_hold & rcv = R_IDLE
==>
begin
  vcopy_hold := true;
  error_event(E_VCOPY);
  rcv := R_HELD;
  tick();
end;

-- a verified write to the upset entry gives it good parity again, whether or not commits are held
rule "program writes the upset entry again"
  vcopy_bad
==>
begin
  vcopy_bad := false;
  tick();
end;

-- the hold flag itself is reported from its own state
rule "hold flag upset"
  faults < Faults & !vcopy_hold & sm != S_SAFE
==>
begin
  faults := faults + 1;
  vcopy_hold := true;
  if rcv != R_ROLLBACK then error_event(E_VCOPY); endif;
  tick();
end;

rule "epoch checkpoint upset"
  faults < Faults & ckpt_valid & !ckpt_bad & sm != S_SAFE
==>
begin
  faults := faults + 1;
  ckpt_bad := true;
  tick();
end;

-- the walker asks for a close, and the next commit rewrites the checkpoint
rule "walker finds the checkpoint upset"
  ckpt_bad & closed_last = -1 & open_count > 0 & rcv = R_IDLE
==>
begin
  close_epoch();
  commit_if_done();
  tick();
end;

rule "upset during the rollback"
  faults < Faults & rcv = R_ROLLBACK
==>
begin
  faults := faults + 1;
  error_event(E_LOCKSTEP);
  tick();
end;

------------------------------------------------------------------------------
-- safety manager

rule "safety manager receives"
  q[U_SM].n > 0 & sm != S_SAFE
==>
var m: msg_t; reset: boolean;
begin
  m := q[U_SM].m[0];
  pop(U_SM);
  switch m.kind
  case M_ERR:
    -- two rollbacks to one checkpoint; an error during a rollback waits for its end
    reset := m.err = E_CKPT_RESTORE | m.err = E_REPLAY | !ckpt_valid | rb_count = RollbackMax;
    -- every rung of the ladder restarts the bound
    steps := 0;
    if reset & reboot_window then
      -- safe mode holds the core complex in reset
      core_reset();
      sm := S_SAFE;
      pending_err := false;
    elsif reset then
      core_reset();
      sm := S_RUN;
      rb_count := 0;
      rb_pending := false;
      sm_commit := false;
      reboot_window := true;
      pending_err := false;
    elsif sm = S_ROLLBACK then
      rb_pending := true;
    else
      request_rollback();
    endif;
  else
    error "safety manager: unexpected message";
  endswitch;
  tick();
end;

-- A commit counts only while no rollback is under way. Taken after an error of the same cycle,
-- it falls into the rollback that error starts.
rule "safety manager takes the commit"
  sm_commit
==>
begin
  if sm = S_RUN then rb_count := 0; endif;
  sm_commit := false;
end;

-- the reboot window closes once the program has run through again
rule "reboot window ends"
  reboot_window & sm != S_SAFE & arch.pc = NumSlots & committed + 1 = arch.next & sb_n = 0 & rcv = R_IDLE
==>
begin
  reboot_window := false;
  pending_err := false;
  steps := 0;
end;

function finished(): boolean;
begin
  return sm = S_SAFE |
         (!reboot_window & core = C_RUN & arch.pc = NumSlots & arch.irqs % 2 = 0 &
          !vic_pending & !vic_again & !vic_unconfirmed & !sirq & !sirq_unconfirmed &
          committed + 1 = arch.next &
          sb_n = 0 & rcv = R_IDLE & q[U_LS].n = 0 & q[U_EPU].n = 0 & q[U_RCV].n = 0 &
          q[U_CORE].n = 0 & q[U_SM].n = 0 & !vcopy_bad & !vcopy_hold & !pend_valid);
end;

rule "finished"
  finished()
==>
begin
end;

------------------------------------------------------------------------------
-- properties

invariant "fault-free run reads each device once"
  sm = S_SAFE | (pops[ADDR_DEV] <= 1 & pops[ADDR_VIC] <= rises);

invariant "every rise of the source is one handler run"
  !finished() | sm = S_SAFE | rebooted | arch.irqs = 2 * rises;

invariant "finished run is exact"
  !finished() | sm = S_SAFE |
  (arch.data = (pops[ADDR_DEV] * (pops[ADDR_DEV] + 1) / 2 +
                pops[ADDR_VIC] * (pops[ADDR_VIC] + 1) / 2) % 8 &
   drained_last = 3 & !arch.corrupt);

invariant "stuck divider retried past the limit without a rollback"
  rung_flags <= RetryMax + 1;

invariant "stuck divider rolled back past the budget without a core reset"
  rung_rollbacks <= RollbackMax;

invariant "checkpoint never corrupted"
  !ckpt_valid | !ckpt.corrupt;

invariant "replay pointer inside the log"
  replay <= log_n;

liveness "every run finishes or reaches safe mode"
  finished();
