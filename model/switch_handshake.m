-- Timing-set switch handshake, cycle by cycle

const
  BANKS: 4;
  TRAFFIC_BANKS: 1;
  INTERVAL: 5;
  T_RFC: 11;
  T_RP: 1;
  BURST: 2;
  T_CKESR: 1;
  T_XS: 22;
  T_CKE: 2;
  SETTLE: 3;
  DEBT_OWED: 1;
  DEBT_FORCE: 5;
  DEBT_LIMIT: 8;

  -- Debt a switch pulls the layer down to before SRE and before its MRW, and
  -- the power unit before its own SRE
  SWITCH_AHEAD: -4;

  -- Cycles a forced refresh outside a quiesce may serve requests first
  SERVE_LIMIT: 11;

  -- Cycles the sequencer may wait to present SRE after the quiesce has
  -- settled, the scheduler to issue it once presented, and the sequencer to
  -- present the MRW after SRX. The scaled interval ticks four times as often
  -- per refresh slot as the real one, so the pull-in to SWITCH_AHEAD takes
  -- longer than 90 cycles here.
  STALL_LIMIT: 120;

  -- The counterexample of the SRE rule is a stall, which the debt check
  -- would cut short, so that run switches the debt check off.
  CHECK_DEBT: true;

  -- The refresh and power unit with power-down and its own self-refresh, and
  -- the host wake that issues PDX. The run script checks it in a
  -- configuration of its own, because together with the refresh timings the
  -- state space runs past five minutes.
  POWER: false;

  -- Whether the environment may request a commit. The power configuration at
  -- the quarter interval checks the unit's own self-refresh without switches,
  -- because with them it runs past five minutes.
  SWITCHES: true;

  -- Each fault brings back one rule as it stood before a fix, so that the
  -- run script can show the counterexample that the fix removes.
  FAULT: 0;
  F_SRE_WAITS_FOR_QUIESCED: 1;
  F_OWED_NOT_FORCED: 2;
  F_PAY_OWED_ONLY: 3;
  F_SEQ_OWN_EXIT: 4;
  F_SR_NO_PULL_IN: 5;

type
  bank_t: 0..BANKS-1;
  busy_t: 0..T_RFC;
  debt_t: SWITCH_AHEAD..DEBT_LIMIT+2;
  op_t: enum { OP_NONE, OP_ACT, OP_PRE, OP_PREA, OP_REFPB, OP_PDE, OP_PDX, OP_SRE, OP_SRX,
               OP_MRW };
  seq_t: enum { S_IDLE, S_QUIESCE, S_PDX, S_SRE, S_SR_WAIT, S_RATE, S_APPLY, S_SRX,
                S_EXIT, S_MRW, S_END };
  pwr_t: enum { P_ACTIVE, P_PDE_ASK, P_PDE_SENT, P_POWERDOWN, P_PDX_ASK, P_PDX_SENT,
                P_SRE_ASK, P_SRE_SENT, P_SELFREFRESH, P_SRX_ASK, P_SRX_SENT };

  -- what the power unit is asked to do in a cycle: nothing, enter
  -- power-down, enter self-refresh, or leave for traffic (the host wake)
  power_t: 0..3;

  -- what the queue offers the scheduler in a cycle: nothing, an activate
  -- or a column command to one bank
  traffic_t: 0..2*TRAFFIC_BANKS;

  bank_rec_t: record
    open: boolean;
    busy: busy_t;
  end;

var
  -- sequencer
  seq: seq_t;
  settle: 0..SETTLE;
  stall: 0..STALL_LIMIT;
  presented: 0..STALL_LIMIT;
  quiesce: boolean;
  seq_cmd: op_t;
  commit: boolean;
  exit_owed: boolean;
  rate_req: boolean;
  rate_half: boolean;
  active_half: boolean;

  -- PHY and its boundary register
  phy_half: boolean;
  ack_pin: boolean;
  ack_reg: boolean;

  -- scheduler, bank engine and the issue register
  bank: array[bank_t] of bank_rec_t;
  burst: 0..BURST;
  row_op: op_t;
  row_bank: bank_t;
  col_valid: boolean;
  closed_q: boolean;

  -- stack power state, owned by the bank engine
  selfrefresh: boolean;
  ckesr: 0..T_CKESR;
  xs: 0..T_XS;
  powerdown: boolean;
  cke: 0..T_CKE;

  -- refresh and power unit: power state machine and its registered command
  pwr: pwr_t;
  pwr_cmd: op_t;

  -- refresh unit
  timer: 0..INTERVAL-1;
  debt: debt_t;
  pointer: bank_t;
  ref_valid: boolean;
  ref_forced: boolean;
  ref_bank: bank_t;
  serve_count: 0..SERVE_LIMIT;

-- Helpers

function bank_idle(b: bank_t): boolean;
begin
  return !bank[b].open & bank[b].busy = 0;
end;

function all_idle(): boolean;
begin
  return forall b: bank_t do bank_idle(b) end;
end;

function any_open(): boolean;
begin
  return exists b: bank_t do bank[b].open end;
end;

-- A bank command in the issue register masks its bank for one more cycle
function bank_in_issue(b: bank_t): boolean;
begin
  return (row_op = OP_ACT | row_op = OP_PRE | row_op = OP_REFPB) & row_bank = b;
end;

function cmd_empty(): boolean;
begin
  return row_op = OP_NONE & !col_valid;
end;

function quiesced(): boolean;
begin
  return quiesce & closed_q & cmd_empty() & burst = 0;
end;

-- The power unit quiesces the scheduler for its own SRE
function pwr_quiesce(): boolean;
begin
  return pwr = P_SRE_ASK | (pwr = P_SRE_SENT & !selfrefresh & row_op != OP_SRE);
end;

-- The stack takes bank commands only when awake and past tXS, and a channel
-- command in the issue register masks every bank for one more cycle
function awake(): boolean;
begin
  return !selfrefresh & !powerdown & xs = 0 & row_op != OP_SRE & row_op != OP_SRX & row_op != OP_PREA
         & row_op != OP_MRW & row_op != OP_PDE & row_op != OP_PDX;
end;

-- Scheduler legality of the sequencer's command
function maint_legal(op: op_t): boolean;
begin
  switch op
  case OP_PDE: return !selfrefresh & !powerdown & burst = 0
                      & forall b: bank_t do bank[b].busy = 0 end;
  case OP_PDX: return powerdown & cke = 0;
  case OP_SRE: return !selfrefresh & !powerdown & all_idle() & burst = 0;
  case OP_SRX: return selfrefresh & ckesr = 0;
  case OP_MRW: return !selfrefresh & !powerdown & xs = 0 & all_idle() & burst = 0;
  else return false;
  end;
end;

-- The sequencer sees the rate acknowledge through the PHY boundary register
function seq_ack(): boolean;
begin
  return ack_reg;
end;

startstate "reset"
begin
  seq := S_IDLE;
  undefine settle;
  undefine stall;
  presented := 0;
  quiesce := false;
  seq_cmd := OP_NONE;
  commit := false;
  exit_owed := false;
  rate_req := false;
  rate_half := false;
  active_half := false;
  phy_half := false;
  ack_pin := false;
  ack_reg := false;
  for b: bank_t do
    bank[b].open := false;
    bank[b].busy := 0;
  end;
  burst := 0;
  row_op := OP_NONE;
  undefine row_bank;
  col_valid := false;
  closed_q := true;
  selfrefresh := false;
  undefine ckesr;
  xs := 0;
  powerdown := false;
  undefine cke;
  pwr := P_ACTIVE;
  pwr_cmd := OP_NONE;
  timer := 0;
  debt := 0;
  pointer := 0;
  ref_valid := false;
  ref_forced := false;
  ref_bank := 0;
  undefine serve_count;
end;

-- Whether a power request can change the next state
function power_matters(e: power_t): boolean;
begin
  switch e
  case 0: return true;
  case 1, 2: return pwr = P_ACTIVE;
  else return powerdown | pwr = P_PDE_ASK | pwr = P_PDE_SENT | pwr = P_POWERDOWN
              | pwr = P_SRE_ASK | pwr = P_SRE_SENT | pwr = P_SELFREFRESH;
  end;
end;

-- One controller cycle. The queue's offer t, a commit request c, the PHY's
-- answer k and the power request e are free choices of the environment.
-- Requests queued for the refresh bank (due) hold back only polite refreshes.
-- With the power unit in the model, a choice that cannot change the next
-- state is not fired, which keeps the run within its time limit.

ruleset t: traffic_t; c: boolean; k: boolean; e: power_t do
  rule "cycle"
    (POWER ? power_matters(e) : e = 0)
    & (!POWER | ((!c | (seq = S_IDLE & !commit)) & (!k | rate_req | ack_pin)))
    & (SWITCHES | !c)
  ==>
  var next_op: op_t; next_bank: bank_t; next_col: boolean; col_bank: bank_t;
      accept: boolean; maint_pending: boolean; due: boolean;
      close: boolean; serve: boolean; tick: boolean; paid: boolean;
      debt_next: SWITCH_AHEAD-1..DEBT_LIMIT+3; ahead: SWITCH_AHEAD..0;
      seq_next: seq_t; b: bank_t; pointer_next: bank_t;
      maint_cmd: op_t; wake: boolean; pdx_take: boolean; seq_accept: boolean;
      pwr_accept: boolean; others_own: boolean; pd_leave: boolean; sr_leave: boolean;
      pwr_next: pwr_t; stack_free: boolean; sr_fill: boolean;
  begin
    -- Stack and PHY checks of the command in the issue register
    if row_op = OP_SRX & (ack_pin | phy_half != active_half) then
      error "SRX with the PHY rate not settled";
    end;
    if row_op = OP_SRE & (!all_idle() | burst != 0) then
      error "SRE with a bank busy or a burst in flight";
    end;
    if row_op = OP_MRW & (!all_idle() | burst != 0 | selfrefresh | xs != 0) then
      error "MRW with a bank busy, a burst in flight or before tXS";
    end;
    if row_op = OP_PDE & (powerdown | selfrefresh) then
      error "PDE while not awake";
    end;
    if row_op = OP_PDX & !powerdown then
      error "PDX outside power-down";
    end;
    if (row_op = OP_SRE | row_op = OP_SRX) & powerdown then
      error "SRE or SRX in power-down";
    end;

    -- Scheduler: one row command and one column command. The sequencer's
    -- command goes ahead of the power unit's, and a host wake in power-down
    -- loads PDX ahead of both.
    wake := e = 3;
    maint_pending := seq_cmd != OP_NONE | pwr_cmd != OP_NONE;
    maint_cmd := (seq_cmd != OP_NONE) ? seq_cmd : pwr_cmd;
    due := t != 0;
    serve := ref_forced & due & !quiesce & !isundefined(serve_count) & serve_count < SERVE_LIMIT;
    close := ref_forced & !serve;
    next_op := OP_NONE;
    undefine next_bank;
    next_col := false;
    accept := false;
    seq_accept := false;
    pwr_accept := false;
    pdx_take := powerdown & wake & maint_legal(OP_PDX) & row_op != OP_PDX;
    if pdx_take then
      next_op := OP_PDX;
      pwr_accept := seq_cmd = OP_NONE & pwr_cmd = OP_PDX;
    elsif maint_pending & cmd_empty() & maint_legal(maint_cmd) then
      next_op := maint_cmd;
      seq_accept := seq_cmd != OP_NONE;
      pwr_accept := seq_cmd = OP_NONE;
    elsif (quiesce | pwr_quiesce()) & cmd_empty() & any_open() & awake() then
      next_op := OP_PREA;
    elsif close & !maint_pending & awake()
          & !bank_in_issue(ref_bank) then
      if bank[ref_bank].open then
        next_op := OP_PRE;
        next_bank := ref_bank;
      elsif bank[ref_bank].busy = 0 & row_op != OP_ACT & row_op != OP_REFPB then
        next_op := OP_REFPB;
        next_bank := ref_bank;
      end;
    end;
    accept := seq_accept;
    if next_op = OP_NONE & t >= 1 & t <= TRAFFIC_BANKS & !quiesce & !pwr_quiesce() & !maint_pending
       & awake() then
      b := t - 1;
      if bank_idle(b) & !(close & b = ref_bank) & row_op != OP_ACT & row_op != OP_REFPB
         & !bank_in_issue(b) then
        next_op := OP_ACT;
        next_bank := b;
      end;
    end;
    if next_op = OP_NONE & ref_valid & !ref_forced & !due & !quiesce & !pwr_quiesce() & !maint_pending
       & awake()
       & bank_idle(ref_bank) & row_op != OP_ACT & row_op != OP_REFPB
       & !bank_in_issue(ref_bank) then
      next_op := OP_REFPB;
      next_bank := ref_bank;
    end;
    if t > TRAFFIC_BANKS & !quiesce & !pwr_quiesce() & !maint_pending & awake() then
      col_bank := t - TRAFFIC_BANKS - 1;
      if bank[col_bank].open & !(close & col_bank = ref_bank)
         & !bank_in_issue(col_bank) then
        next_col := true;
      end;
    end;

    -- Refresh debt, paid by the REFPB in the issue register
    tick := !selfrefresh & timer = INTERVAL - 1;
    paid := row_op = OP_REFPB;
    debt_next := debt + (tick ? 1 : 0);
    if paid & debt_next > SWITCH_AHEAD then debt_next := debt_next - 1; end;
    if CHECK_DEBT & debt_next > DEBT_LIMIT then
      error "refresh debt past its limit";
    end;
    pointer_next := pointer;
    if paid then pointer_next := (row_bank = BANKS - 1) ? 0 : row_bank + 1; end;
    if paid & seq = S_EXIT then exit_owed := false; end;

    -- Sequencer
    seq_next := seq;
    switch seq
    case S_IDLE:
      if commit then
        seq_next := S_QUIESCE;
        settle := 0;
        stall := 0;
      end;
    case S_QUIESCE:
      stack_free := !powerdown & !selfrefresh & pwr = P_ACTIVE;
      if settle < SETTLE then
        settle := settle + 1;
      elsif FAULT = F_SEQ_OWN_EXIT & powerdown then
        seq_next := S_PDX;
        undefine settle;
        stall := 0;
      elsif FAULT = F_SEQ_OWN_EXIT & selfrefresh then
        seq_next := S_SR_WAIT;
        undefine settle;
        stall := 0;
      elsif (FAULT = F_SEQ_OWN_EXIT | stack_free)
            & (FAULT = F_SRE_WAITS_FOR_QUIESCED ? quiesced() : !ref_forced) then
        seq_next := S_SRE;
        undefine settle;
        stall := 0;
      elsif stall = STALL_LIMIT then
        error "SRE not presented within its bound";
      else
        stall := stall + 1;
      end;
    case S_PDX:
      if accept then
        seq_next := S_QUIESCE;
        settle := 0;
        stall := 0;
      elsif stall = STALL_LIMIT then
        error "PDX not issued within its bound";
      else
        stall := stall + 1;
      end;
    case S_SRE:
      if accept then
        seq_next := S_SR_WAIT;
        stall := 0;
      elsif stall = STALL_LIMIT then
        error "SRE not issued within its bound";
      else
        stall := stall + 1;
      end;
    case S_SR_WAIT:
      if selfrefresh & !seq_ack() then
        if rate_req then error "rate request raised twice"; end;
        if ack_pin then error "rate request raised over a high acknowledge"; end;
        rate_req := true;
        rate_half := !active_half;
        seq_next := S_RATE;
        undefine stall;
      elsif stall = STALL_LIMIT then
        error "self-refresh not reached within its bound";
      else
        stall := stall + 1;
      end;
    case S_RATE:
      if seq_ack() then
        rate_req := false;
        seq_next := S_APPLY;
      end;
    case S_APPLY:
      if !selfrefresh | phy_half != rate_half then
        error "timing set applied outside self-refresh or before the PHY rate";
      end;
      active_half := rate_half;
      seq_next := S_SRX;
    case S_SRX:
      if accept then
        seq_next := S_EXIT;
        exit_owed := ref_forced;
        stall := 0;
      end;
    case S_EXIT:
      if !exit_owed & (FAULT = F_PAY_OWED_ONLY | !ref_forced) then
        seq_next := S_MRW;
        undefine stall;
      elsif stall = STALL_LIMIT then
        error "MRW not presented within its bound";
      else
        stall := stall + 1;
      end;
    case S_MRW:
      if accept then seq_next := S_END; end;
    case S_END:
      commit := false;
      seq_next := S_IDLE;
    end;
    if seq = S_IDLE & !commit & c then commit := true; end;

    -- Register the sequencer's outputs from the next state
    quiesce := seq_next != S_IDLE & seq_next != S_END;
    switch seq_next
    case S_PDX: seq_cmd := OP_PDX;
    case S_SRE: seq_cmd := OP_SRE;
    case S_SRX: seq_cmd := seq_ack() ? OP_NONE : OP_SRX;
    case S_MRW: seq_cmd := OP_MRW;
    else seq_cmd := OP_NONE;
    end;
    seq := seq_next;

    -- A presented command must be accepted within the bound
    if seq_cmd = OP_NONE | accept then
      presented := 0;
    elsif presented = STALL_LIMIT then
      error "sequencer command not accepted within its bound";
    else
      presented := presented + 1;
    end;

    -- Refresh and power unit, from the quiesce and the issue register as
    -- they stand at the start of the cycle
    others_own := quiesce;
    pd_leave := others_own | ref_forced | wake;
    sr_leave := others_own | wake;
    pwr_next := pwr;
    sr_fill := false;
    switch pwr
    case P_ACTIVE:
      if !powerdown & !selfrefresh & !others_own & !ref_forced then
        if e = 1 then pwr_next := P_PDE_ASK; end;
      end;

      -- Own self-refresh: force refreshes until the layer is SWITCH_AHEAD
      -- ahead, then present SRE
      if FAULT = F_SR_NO_PULL_IN then
        if !powerdown & !selfrefresh & !others_own & !ref_forced & e = 2 then
          pwr_next := P_SRE_ASK;
        end;
      elsif !powerdown & !selfrefresh & !others_own & e = 2 & debt_next < DEBT_FORCE then
        if debt_next <= SWITCH_AHEAD then
          pwr_next := P_SRE_ASK;
        else
          sr_fill := true;
        end;
      end;
    case P_PDE_ASK:
      if pwr_accept then
        pwr_next := P_PDE_SENT;
      elsif others_own | ref_forced | wake then
        pwr_next := P_ACTIVE;
      end;
    case P_PDE_SENT:
      if row_op = OP_PDX then
        pwr_next := P_PDX_SENT;
      elsif powerdown then
        pwr_next := pd_leave ? P_PDX_ASK : P_POWERDOWN;
      end;
    case P_POWERDOWN:
      if row_op = OP_PDX then
        pwr_next := P_PDX_SENT;
      elsif pd_leave then
        pwr_next := P_PDX_ASK;
      end;
    case P_PDX_ASK:
      if pwr_accept | row_op = OP_PDX then
        pwr_next := P_PDX_SENT;
      end;
    case P_PDX_SENT:
      if !powerdown then pwr_next := P_ACTIVE; end;
    case P_SRE_ASK:
      if pwr_accept then
        pwr_next := P_SRE_SENT;
      elsif others_own | ref_forced | wake then
        pwr_next := P_ACTIVE;
      end;
    case P_SRE_SENT:
      if selfrefresh then
        pwr_next := sr_leave ? P_SRX_ASK : P_SELFREFRESH;
      end;
    case P_SELFREFRESH:
      if sr_leave then pwr_next := P_SRX_ASK; end;
    case P_SRX_ASK:
      if pwr_accept then pwr_next := P_SRX_SENT; end;
    case P_SRX_SENT:
      if !selfrefresh then pwr_next := P_ACTIVE; end;
    end;
    pwr := pwr_next;
    switch pwr_next
    case P_PDE_ASK: pwr_cmd := OP_PDE;
    case P_PDX_ASK: pwr_cmd := OP_PDX;
    case P_SRE_ASK: pwr_cmd := OP_SRE;
    case P_SRX_ASK: pwr_cmd := OP_SRX;
    else pwr_cmd := OP_NONE;
    end;

    -- PHY: answers a rate request, then drops its acknowledge after the request
    ack_reg := ack_pin;
    if k & rate_req & !ack_pin then
      ack_pin := true;
      phy_half := rate_half;
    elsif k & !rate_req & ack_pin then
      ack_pin := false;
    end;

    -- Stack power state from the issue register
    if row_op = OP_PDE then
      powerdown := true;
      cke := T_CKE;
    elsif row_op = OP_PDX then
      powerdown := false;
      undefine cke;
    elsif powerdown & cke > 0 then
      cke := cke - 1;
    end;
    if row_op = OP_SRE then
      selfrefresh := true;
      ckesr := T_CKESR;
    elsif row_op = OP_SRX then
      selfrefresh := false;
      undefine ckesr;
      xs := T_XS;
    else
      if selfrefresh & ckesr > 0 then ckesr := ckesr - 1; end;
      if xs > 0 then xs := xs - 1; end;
    end;

    -- Banks and bursts age, then take the issued commands
    for x: bank_t do
      if bank[x].busy > 0 then bank[x].busy := bank[x].busy - 1; end;
    end;
    if burst > 0 then burst := burst - 1; end;
    switch row_op
    case OP_ACT:
      bank[row_bank].open := true;
    case OP_PRE:
      bank[row_bank].open := false;
      bank[row_bank].busy := T_RP;
    case OP_PREA:
      for x: bank_t do
        if bank[x].open then
          bank[x].open := false;
          bank[x].busy := T_RP;
        end;
      end;
    case OP_REFPB:
      bank[row_bank].busy := T_RFC;
    else
    end;
    if next_col then burst := BURST; end;
    row_op := next_op;
    if next_op = OP_ACT | next_op = OP_PRE | next_op = OP_REFPB then
      row_bank := next_bank;
    else
      undefine row_bank;
    end;
    col_valid := next_col;
    closed_q := all_idle();

    -- Refresh unit registers
    if !selfrefresh then
      timer := (timer = INTERVAL - 1) ? 0 : timer + 1;
    end;
    debt := (debt_next > DEBT_LIMIT + 2) ? DEBT_LIMIT + 2 : debt_next;
    pointer := pointer_next;
    ahead := (FAULT = F_PAY_OWED_ONLY) ? 0 : SWITCH_AHEAD;
    ref_forced := debt_next >= DEBT_FORCE
                  | (quiesce & FAULT != F_OWED_NOT_FORCED & debt_next > ahead)
                  | sr_fill;
    ref_valid := debt_next >= DEBT_OWED | ref_forced;
    ref_bank := pointer_next;
    if !ref_forced then
      undefine serve_count;
    elsif isundefined(serve_count) then
      serve_count := 0;
    elsif serve_count < SERVE_LIMIT then
      serve_count := serve_count + 1;
    end;
  end;
end;
