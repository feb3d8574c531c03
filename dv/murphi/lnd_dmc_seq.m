-- DRAM controller sequencer model

const
  NUM_SETS : 2;
  DEBT_LIMIT : 8;
  DEBT_URGENT : 6;
  DEBT_PULL_IN : -7;
  SWITCH_TICKS : 2;
  ABANDON_TICKS : 1;
  MAX_OPS : 4;
  UPDATES : 2;
  DECLINES : 1;
  -- an acknowledged update lasts at most UPDATE_TICKS intervals, and begins
  -- with the debt at most PAY_LIMIT
  UPDATE_TICKS : 4;
  PAY_LIMIT : 3;
  -- the blocked steps of a switch left after an update that ends in them last at
  -- most TAIL_TICKS intervals
  TAIL_TICKS : 1;

  -- sequencer rules, each false in a counterexample run
  FIX_FSP_BEFORE_CLOCK : true;
  FIX_VRCG : true;
  FIX_FSP_WR : true;
  FIX_SWITCH_PAYDOWN : true;
  FIX_FC_WAIT : true;
  FIX_ABANDON_RESELECT : true;
  FIX_INIT_TIMEOUT : true;
  FIX_UPDATE_ANY_STATE : true;
  FIX_NO_INIT_DURING_UPDATE : true;
  FIX_PD_REFRESH_WAKE : true;
  FIX_REFUSE_BUSY : true;
  FIX_MRR_STATE : true;
  FIX_UPDATE_PAYDOWN : true;

type
  set_t : 0..NUM_SETS-1;
  -- -1 is the device's reset value of a set point
  set_opt_t : -1..NUM_SETS-1;
  fsp_t : 0..1;
  debt_t : -DEBT_LIMIT-1..DEBT_LIMIT+1;

  phase_t : enum {
    P_RESET, P_INIT_DFI, P_INIT_RESET, P_INIT_MR13, P_INIT_MRS, P_INIT_ZQ, P_INIT_ZQL,
    P_NORMAL, P_PD, P_SR_ENTRY, P_SR, P_SR_ZQ, P_SR_ZQL,
    P_SW_DRAIN, P_SW_PAY, P_SW_FSPWR, P_SW_MRS, P_SW_FSPOP, P_SW_INIT, P_SW_FC,
    P_SW_REF, P_SW_ZQ, P_SW_ZQL,
    P_AB_WAIT, P_AB_FC, P_AB_VRCG
  };

  dev_state_t : enum { D_RESET, D_IDLE, D_ACTIVE, D_PD, D_SR };
  wait_t : enum { W_NONE, W_XP, W_SR, W_XSR, W_ZQCAL, W_ZQLAT, W_FC };
  cmd_t : enum { C_TRAFFIC, C_PRE, C_REF, C_MRW13, C_MRW_SET, C_MRR, C_SRE, C_SRX,
                 C_PDE, C_PDX, C_ZQ_START, C_ZQ_LATCH, C_RESET_RELEASE };

var
  -- sequencer
  phase : phase_t;
  active : set_t;
  target : set_t;
  init_start : boolean;
  frequency : set_t;
  answered : boolean;
  upd_ack : boolean;
  mrr_pending : boolean;
  fail : boolean;
  debt : debt_t;
  ticks : 0..SWITCH_TICKS+ABANDON_TICKS;
  tail : boolean;
  tail_ticks : 0..TAIL_TICKS;
  ops : 0..MAX_OPS;

  -- device
  dev : dev_state_t;
  pd_active : boolean;
  wait : wait_t;
  fsp_op : fsp_t;
  fsp_wr : fsp_t;
  vrcg : boolean;
  point : array [fsp_t] of set_opt_t;
  zq_started : boolean;

  -- PHY
  clock : set_t;
  complete : boolean;
  changing : boolean;
  refusing : boolean;
  declines : 0..DECLINES;
  upd_req : boolean;
  updates : 0..UPDATES;
  upd_ticks : 0..UPDATE_TICKS;

-- Phases

function initializing() : boolean;
begin
  return phase = P_INIT_DFI | phase = P_INIT_RESET | phase = P_INIT_MR13
       | phase = P_INIT_MRS | phase = P_INIT_ZQ | phase = P_INIT_ZQL;
end;

-- Refresh is blocked from the first MR13 write of a switch to the end of tFC
function refresh_blocked() : boolean;
begin
  return phase = P_SW_FSPWR | phase = P_SW_MRS | phase = P_SW_FSPOP | phase = P_SW_INIT
       | phase = P_SW_FC | phase = P_AB_WAIT | phase = P_AB_FC;
end;

function abandoning() : boolean;
begin
  return phase = P_AB_WAIT | phase = P_AB_FC | phase = P_AB_VRCG;
end;

-- The debt does not rise in reset, initialization and self-refresh
function counting() : boolean;
begin
  return phase != P_RESET & !initializing() & phase != P_SR_ENTRY & phase != P_SR
       & phase != P_SR_ZQ & phase != P_SR_ZQL;
end;

-- From the MR13 write that moves FSP-OP until FC has passed after the clock
-- change, or on the abandon path, no refresh can go
function fc_window() : boolean;
begin
  return phase = P_SW_INIT | phase = P_SW_FC | phase = P_AB_WAIT | phase = P_AB_FC;
end;

-- An update request that needs a pay-down where none can go lets the running
-- operation go on to a point where one can
function pay_first() : boolean;
begin
  return FIX_UPDATE_PAYDOWN & upd_req & !upd_ack & counting() & debt > PAY_LIMIT
       & (phase = P_PD | fc_window());
end;

-- The sequencer issues commands only with no PHY update open and no wait running
function may_issue() : boolean;
begin
  return (!upd_req | pay_first()) & !upd_ack & wait = W_NONE & !changing;
end;

-- REF all banks paid before an update's acknowledge
function pay_enabled() : boolean;
begin
  return FIX_UPDATE_PAYDOWN & upd_req & !upd_ack & counting() & debt > PAY_LIMIT
       & phase != P_PD & !fc_window() & !changing & !mrr_pending
       & (wait = W_NONE | wait = W_ZQCAL);
end;

-- REF may also go during ZQCAL, between START and LATCH
function refresh_allowed() : boolean;
begin
  return (phase = P_NORMAL | phase = P_SW_DRAIN | phase = P_SW_PAY | phase = P_SW_REF
          | phase = P_INIT_ZQL | phase = P_SR_ZQL | phase = P_SW_ZQL)
       & !upd_req & !upd_ack & !changing & (wait = W_NONE | wait = W_ZQCAL)
       & !mrr_pending;
end;

-- Waits that are short against a refresh interval at the highest rate
function short_wait() : boolean;
begin
  return wait = W_XP | wait = W_XSR | wait = W_ZQLAT;
end;

-- A PHY update request after FSP-OP moved and before dfi_init_start abandons
-- the switch, because the clock change could otherwise end outside tFC
function update_abandons() : boolean;
begin
  return FIX_FSP_BEFORE_CLOCK & phase = P_SW_INIT & !init_start & !answered & upd_req
       & !upd_ack;
end;

-- A switch that sees an update after FSP-OP moved is abandoned before the
-- acknowledge
function ack_allowed() : boolean;
begin
  return upd_req & !upd_ack & !init_start & !answered
       & (FIX_UPDATE_ANY_STATE | phase = P_NORMAL | phase = P_PD)
       & !(FIX_FSP_BEFORE_CLOCK & phase = P_SW_INIT)
       & (FIX_UPDATE_PAYDOWN -> !counting() | debt <= PAY_LIMIT);
end;

-- Actions that take no time against a refresh interval. The steps that an update
-- lets run on for a pay-down end within two FC waits.
function urgent() : boolean;
begin
  return ack_allowed()
       | update_abandons()
       | (upd_ack & !upd_req)
       | (init_start & !answered & complete & upd_req)
       | (init_start & answered & !complete & upd_req)
       | (answered & complete)
       | mrr_pending
       | (debt >= DEBT_URGENT & refresh_allowed())
       | ((phase = P_SW_PAY | phase = P_SW_REF) & debt > 0 & may_issue())
       | (phase = P_PD & debt > 0 & FIX_PD_REFRESH_WAKE & may_issue())
       | pay_enabled()
       | pay_first();
end;

-- Device

-- Every command the device takes is checked here
procedure send(c : cmd_t; op : fsp_t; wr : fsp_t; vr : boolean; s : set_t);
begin
  if upd_ack then
    error "command during a PHY update";
  end;
  if changing then
    error "command while the PHY changes the clock";
  end;
  if wait = W_FC then
    error "command during tFC";
  end;
  if wait != W_NONE & !(wait = W_ZQCAL & c = C_REF) then
    error "command before a wait of the device has passed";
  end;
  if dev = D_RESET & c != C_RESET_RELEASE then
    error "command to a device in reset";
  end;
  if dev = D_PD & c != C_PDX then
    error "command in power-down";
  end;
  if dev = D_SR & c != C_SRX then
    error "command in self-refresh";
  end;

  -- the MR13 write that moves FSP-OP is the one command taken at another clock
  if !(c = C_MRW13 & op != fsp_op) & dev != D_RESET then
    if point[fsp_op] != -1 & point[fsp_op] != clock then
      error "command at a clock whose set does not match the operating set point";
    end;
  end;

  switch c
  case C_TRAFFIC:
    dev := D_ACTIVE;
  case C_PRE:
    dev := D_IDLE;
  case C_REF:
    if dev != D_IDLE then
      error "REF all banks with a bank open";
    end;
    debt := debt - 1;
  case C_MRW13:
    if dev != D_IDLE then
      error "MRW with a bank open";
    end;
    if op != fsp_op & !vr then
      error "FSP-OP moved without VRCG high current";
    end;
    if op != fsp_op then
      wait := W_FC;
    end;
    fsp_op := op;
    fsp_wr := wr;
    vrcg := vr;
  case C_MRW_SET:
    if dev != D_IDLE then
      error "MRW with a bank open";
    end;
    if fsp_wr = fsp_op & s != clock then
      error "operating set point written for a set whose clock does not run";
    end;
    point[fsp_wr] := s;
  case C_MRR:
    if mrr_pending then
      error "MRR while an MRR is outstanding";
    end;
    mrr_pending := true;
  case C_SRE:
    if dev != D_IDLE then
      error "SRE with a bank open";
    end;
    dev := D_SR;
    wait := W_SR;
  case C_SRX:
    if dev != D_SR then
      error "SRX outside self-refresh";
    end;
    dev := D_IDLE;
    wait := W_XSR;
  case C_PDE:
    pd_active := dev = D_ACTIVE;
    dev := D_PD;
  case C_PDX:
    if dev != D_PD then
      error "power-down exit outside power-down";
    end;
    if pd_active then
      dev := D_ACTIVE;
    else
      dev := D_IDLE;
    end;
    undefine pd_active;
    wait := W_XP;
  case C_ZQ_START:
    if dev != D_IDLE then
      error "ZQCAL START with a bank open";
    end;
    zq_started := true;
    wait := W_ZQCAL;
  case C_ZQ_LATCH:
    if !zq_started then
      error "ZQCAL LATCH without START";
    end;
    zq_started := false;
    wait := W_ZQLAT;
  case C_RESET_RELEASE:
    if dev != D_RESET then
      error "RESET_n released twice";
    end;
    dev := D_IDLE;
    wait := W_XSR;
  end;
end;

procedure cmd(c : cmd_t);
begin
  send(c, fsp_op, fsp_wr, vrcg, clock);
end;

procedure mr13(op : fsp_t; wr : fsp_t; vr : boolean);
begin
  send(C_MRW13, op, wr, vr, clock);
end;

procedure resume();
begin
  phase := P_NORMAL;
  ticks := 0;
  tail := false;
  tail_ticks := 0;
  undefine target;
end;

-- Start state: the boot set is either set

ruleset boot : set_t do
  startstate
  begin
    phase := P_RESET;
    active := boot;
    undefine target;
    init_start := false;
    undefine frequency;
    answered := false;
    upd_ack := false;
    mrr_pending := false;
    fail := false;
    debt := 0;
    ticks := 0;
    tail := false;
    tail_ticks := 0;
    ops := 0;
    dev := D_RESET;
    undefine pd_active;
    wait := W_NONE;
    fsp_op := 0;
    fsp_wr := 0;
    vrcg := false;
    point[0] := -1;
    point[1] := -1;
    zq_started := false;
    clock := 0;
    complete := true;
    changing := false;
    refusing := false;
    declines := DECLINES;
    upd_req := false;
    updates := UPDATES;
    upd_ticks := 0;
  end;
end;

-- Initialization

rule "software starts initialization"
  phase = P_RESET & (fail -> ops < MAX_OPS)
==>
begin
  if fail then
    ops := ops + 1;
  end;
  fail := false;
  phase := P_INIT_DFI;
end;

rule "sequencer stays in reset"
  phase = P_RESET
==>
begin
end;

rule "sequencer raises dfi_init_start for the boot set"
  phase = P_INIT_DFI & !init_start & !answered & complete
  & (FIX_NO_INIT_DURING_UPDATE -> !upd_req & !upd_ack)
==>
begin
  if upd_req | upd_ack then
    error "dfi_init_start raised while a PHY update is open";
  end;
  init_start := true;
  frequency := active;
end;

rule "initialization: RESET_n and CKE rise"
  phase = P_INIT_RESET & may_issue()
==>
begin
  cmd(C_RESET_RELEASE);
  phase := P_INIT_MR13;
end;

rule "initialization: MR13 selects set point 0"
  phase = P_INIT_MR13 & may_issue()
==>
begin
  mr13(0, 0, false);
  phase := P_INIT_MRS;
end;

rule "initialization: mode registers of the boot set"
  phase = P_INIT_MRS & may_issue()
==>
begin
  send(C_MRW_SET, fsp_op, fsp_wr, vrcg, active);
  phase := P_INIT_ZQ;
end;

rule "initialization: ZQCAL START"
  phase = P_INIT_ZQ & may_issue()
==>
begin
  cmd(C_ZQ_START);
  phase := P_INIT_ZQL;
end;

rule "initialization: ZQCAL LATCH, Normal"
  phase = P_INIT_ZQL & may_issue()
==>
begin
  cmd(C_ZQ_LATCH);
  debt := 0;
  resume();
end;

-- DFI init handshake, at initialization and in a switch

rule "PHY drops dfi_init_complete"
  init_start & complete & !answered & !upd_req & !upd_ack & !refusing
==>
begin
  complete := false;
  changing := true;
  answered := true;
end;

-- The PHY may ignore a handshake, and the sequencer then sees no answer
rule "PHY ignores dfi_init_start"
  init_start & complete & !answered & !refusing & declines > 0
==>
begin
  refusing := true;
  declines := declines - 1;
end;

rule "PHY changes the clock and raises dfi_init_complete"
  changing
==>
begin
  if frequency != clock & dev != D_RESET & dev != D_SR & wait != W_FC then
    error "clock changed outside tFC";
  end;
  if dev != D_RESET & point[fsp_op] != -1 & point[fsp_op] != frequency then
    error "clock changed to a set that the operating set point does not hold";
  end;
  clock := frequency;
  changing := false;
  complete := true;
end;

-- A PHY update request after the drop lowers dfi_init_start, and the clock
-- change still finishes
rule "sequencer lowers dfi_init_start for a PHY update"
  init_start & answered & !complete & upd_req
==>
begin
  init_start := false;
end;

rule "sequencer sees the handshake end"
  answered & complete
==>
begin
  init_start := false;
  answered := false;
  undefine frequency;
  if phase = P_INIT_DFI then
    phase := P_INIT_RESET;
  elsif phase = P_SW_INIT then
    active := target;
    if FIX_FSP_BEFORE_CLOCK then
      phase := P_SW_FC;
    else
      phase := P_SW_FSPOP;
    end;
  else
    error "dfi_init_complete rose in a state that does not expect it";
  end;
end;

-- No answer within INIT_RESPONSE, or a PHY update request before the answer
rule "sequencer gives up the handshake"
  init_start & !answered & complete & (FIX_INIT_TIMEOUT | upd_req)
==>
begin
  init_start := false;
  refusing := false;
  undefine frequency;
  if phase = P_INIT_DFI then
    -- an update only delays initialization, which raises dfi_init_start again
    if !upd_req then
      fail := true;
      phase := P_RESET;
    end;
  elsif phase = P_SW_INIT then
    fail := true;
    if FIX_ABANDON_RESELECT then
      phase := P_AB_WAIT;
    else
      phase := P_AB_VRCG;
    end;
  else
    error "handshake given up in a state that does not run one";
  end;
end;

rule "sequencer abandons a switch for an update after FSP-OP moved"
  update_abandons()
==>
begin
  fail := true;
  if FIX_ABANDON_RESELECT then
    phase := P_AB_WAIT;
  else
    phase := P_AB_VRCG;
  end;
end;

-- The handshake of step 7 must fit in tFC, so tFC ends only after it
rule "device wait passes"
  wait != W_NONE & (wait = W_FC -> !init_start & !changing & phase != P_SW_INIT)
==>
begin
  wait := W_NONE;
end;

-- Normal operation

rule "request arrives"
  ops < MAX_OPS & (phase = P_NORMAL | phase = P_PD | phase = P_SR) & may_issue()
==>
begin
  ops := ops + 1;
  if phase = P_NORMAL then
    cmd(C_TRAFFIC);
  elsif phase = P_PD then
    cmd(C_PDX);
    phase := P_NORMAL;
  else
    cmd(C_SRX);
    phase := P_SR_ZQ;
  end;
end;

rule "channel idle: power-down"
  ops < MAX_OPS & phase = P_NORMAL & may_issue() & !mrr_pending
==>
begin
  ops := ops + 1;
  cmd(C_PDE);
  phase := P_PD;
end;

rule "refresh falls due in power-down"
  phase = P_PD & debt > 0 & FIX_PD_REFRESH_WAKE & may_issue()
==>
begin
  cmd(C_PDX);
  phase := P_NORMAL;
end;

rule "power-down left for an update's pay-down"
  phase = P_PD & pay_first() & may_issue()
==>
begin
  cmd(C_PDX);
  phase := P_NORMAL;
end;

rule "refresh all banks"
  refresh_allowed() & debt > DEBT_PULL_IN
==>
begin
  if dev = D_ACTIVE then
    cmd(C_PRE);
  end;
  cmd(C_REF);
end;

rule "MR4 poll"
  ops < MAX_OPS & (phase = P_NORMAL | (!FIX_MRR_STATE & (phase = P_PD | phase = P_SR)))
  & may_issue() & !mrr_pending
==>
begin
  ops := ops + 1;
  cmd(C_MRR);
end;

rule "MR4 data returns"
  mrr_pending
==>
begin
  if phase != P_NORMAL & phase != P_SW_DRAIN & phase != P_SR_ENTRY then
    error "MRR data in a state that does not expect it";
  end;
  mrr_pending := false;
end;

-- Self-refresh

-- A request in power-down leaves power-down first. A refused request changes
-- nothing.
rule "software enters self-refresh"
  ops < MAX_OPS & phase != P_RESET & !initializing()
==>
begin
  ops := ops + 1;
  if phase = P_PD & may_issue() then
    cmd(C_PDX);
    phase := P_SR_ENTRY;
  elsif phase = P_NORMAL & !upd_req & !upd_ack then
    phase := P_SR_ENTRY;
  elsif !FIX_REFUSE_BUSY & phase != P_PD then
    phase := P_SR_ENTRY;
  end;
end;

rule "self-refresh entry: precharge all, SRE"
  phase = P_SR_ENTRY & may_issue() & !mrr_pending
==>
begin
  if dev = D_ACTIVE then
    cmd(C_PRE);
  end;
  cmd(C_SRE);
  phase := P_SR;
end;

rule "self-refresh exit: ZQCAL START"
  phase = P_SR_ZQ & may_issue()
==>
begin
  cmd(C_ZQ_START);
  phase := P_SR_ZQL;
end;

rule "self-refresh exit: ZQCAL LATCH, Normal"
  phase = P_SR_ZQL & may_issue()
==>
begin
  cmd(C_ZQ_LATCH);
  resume();
end;

-- Frequency switch

ruleset t : set_t do
  rule "software requests a switch"
    ops < MAX_OPS & phase != P_RESET
  ==>
  begin
    ops := ops + 1;
    if phase = P_PD & may_issue() & t != active then
      cmd(C_PDX);
      target := t;
      ticks := 0;
      phase := P_SW_DRAIN;
    elsif (phase = P_NORMAL | (!FIX_REFUSE_BUSY & phase != P_PD)) & t != active then
      target := t;
      ticks := 0;
      phase := P_SW_DRAIN;
    end;
  end;
end;

rule "switch: drain and precharge all"
  phase = P_SW_DRAIN & may_issue() & !mrr_pending
==>
begin
  cmd(C_PRE);
  if FIX_SWITCH_PAYDOWN then
    phase := P_SW_PAY;
  elsif FIX_FSP_WR then
    phase := P_SW_FSPWR;
  else
    phase := P_SW_MRS;
  end;
end;

rule "switch: debt paid, MR13 FSP-WR"
  phase = P_SW_PAY & debt <= 0 & may_issue()
==>
begin
  if FIX_FSP_WR then
    phase := P_SW_FSPWR;
  else
    phase := P_SW_MRS;
  end;
end;

rule "switch: MR13 FSP-WR to the inactive set point"
  phase = P_SW_FSPWR & may_issue()
==>
begin
  mr13(fsp_op, 1 - fsp_op, FIX_VRCG);
  phase := P_SW_MRS;
end;

rule "switch: mode registers of the target set"
  phase = P_SW_MRS & may_issue()
==>
begin
  send(C_MRW_SET, fsp_op, fsp_wr, vrcg, target);
  if FIX_FSP_BEFORE_CLOCK then
    phase := P_SW_FSPOP;
  else
    phase := P_SW_INIT;
  end;
end;

rule "switch: MR13 FSP-OP to the new set point"
  phase = P_SW_FSPOP & may_issue()
==>
begin
  mr13(1 - fsp_op, 1 - fsp_op, FIX_VRCG);
  if FIX_FSP_BEFORE_CLOCK then
    phase := P_SW_INIT;
  else
    phase := P_SW_FC;
  end;
end;

rule "switch: raise dfi_init_start"
  phase = P_SW_INIT & !init_start & !answered & complete
  & (FIX_NO_INIT_DURING_UPDATE -> !upd_req & !upd_ack)
==>
begin
  if upd_req | upd_ack then
    error "dfi_init_start raised while a PHY update is open";
  end;
  init_start := true;
  frequency := target;
end;

rule "switch: tFC passed, refresh"
  phase = P_SW_FC & (FIX_FC_WAIT -> wait = W_NONE) & (!upd_req | pay_first()) & !upd_ack
  & !changing
==>
begin
  if debt > 0 then
    cmd(C_REF);
  end;
  phase := P_SW_REF;
end;

rule "switch: MR13 restores VRCG"
  phase = P_SW_REF & debt <= 0 & may_issue()
==>
begin
  mr13(fsp_op, fsp_wr, false);
  phase := P_SW_ZQ;
end;

rule "switch: ZQCAL START"
  phase = P_SW_ZQ & may_issue()
==>
begin
  cmd(C_ZQ_START);
  phase := P_SW_ZQL;
end;

rule "switch: ZQCAL LATCH, Normal"
  phase = P_SW_ZQL & may_issue()
==>
begin
  cmd(C_ZQ_LATCH);
  resume();
end;

-- Abandoned switch: after tFC the old set point is selected again

rule "abandon: MR13 FSP-OP back to the old set point"
  phase = P_AB_WAIT & may_issue()
==>
begin
  mr13(1 - fsp_op, 1 - fsp_op, true);
  phase := P_AB_FC;
end;

rule "abandon: MR13 restores VRCG, Normal"
  (phase = P_AB_FC | phase = P_AB_VRCG) & may_issue()
==>
begin
  mr13(fsp_op, fsp_wr, false);
  resume();
end;

-- PHY update

rule "sequencer pays the debt down before the acknowledge"
  pay_enabled()
==>
begin
  if dev = D_ACTIVE then
    cmd(C_PRE);
  end;
  cmd(C_REF);
end;

rule "PHY raises dfi_phyupd_req"
  updates > 0 & !upd_req & !upd_ack & phase != P_RESET
==>
begin
  updates := updates - 1;
  upd_req := true;
end;

rule "sequencer raises dfi_phyupd_ack"
  ack_allowed() & !changing
==>
begin
  upd_ack := true;
end;

rule "PHY drops dfi_phyupd_req"
  upd_req & upd_ack
==>
begin
  upd_req := false;
end;

rule "sequencer drops dfi_phyupd_ack"
  upd_ack & !upd_req
==>
begin
  upd_ack := false;
  upd_ticks := 0;
  if refresh_blocked() then
    tail := true;
    tail_ticks := 0;
  end;
end;

-- Time

-- A refresh interval passes. Steps of the sequencer outside the states below are
-- short against an interval. The blocked steps of a switch take at most
-- SWITCH_TICKS intervals, and an abandoned switch ABANDON_TICKS more. An
-- acknowledged PHY update lasts at most UPDATE_TICKS intervals in any state, and
-- the blocked steps left after one at most TAIL_TICKS.
rule "refresh interval passes"
  (phase = P_NORMAL | phase = P_PD | phase = P_SR | refresh_blocked() | refresh_allowed()
   | upd_ack)
  & !changing & !urgent() & !short_wait()
  & (upd_ack -> upd_ticks < UPDATE_TICKS)
  & ((refresh_blocked() & !upd_ack) ->
       ticks < SWITCH_TICKS + (abandoning() ? ABANDON_TICKS : 0)
       & (tail -> tail_ticks < TAIL_TICKS))
==>
begin
  if upd_req & !upd_ack then
    error "PHY update not acknowledged within the limit";
  end;
  if upd_ack then
    upd_ticks := upd_ticks + 1;
  elsif refresh_blocked() then
    ticks := ticks + 1;
    if tail then
      tail_ticks := tail_ticks + 1;
    end;
  end;
  if counting() then
    debt := debt + 1;
  end;
end;

-- Properties

invariant "refresh debt within eight intervals"
  debt >= -DEBT_LIMIT & debt <= DEBT_LIMIT;

invariant "device runs the clock of its operating set point after every switch"
  (phase = P_NORMAL & dev != D_RESET & !changing) -> point[fsp_op] = clock;

invariant "active set is the running clock"
  (phase = P_NORMAL & !changing) -> active = clock;

liveness "every operation ends"
  phase = P_NORMAL | phase = P_RESET | phase = P_PD | phase = P_SR;
