-- Grant stage of one PC on registered expiry masks, cycle by cycle, for two
-- banks. Each firing of "clock" is one controller cycle. The source offers any
-- candidate from its register, the grant stage reads only the mask registers
-- and takes the earliest half or slot they allow, and the next masks are made
-- as in chw_bank_timer: a count-down mask is a compare of the present value
-- with constants, a written timer takes the table's mask of the written value
-- at the granted position, and the reopen and precharge timers keep the larger
-- value through a written register that is folded in one cycle later.
-- Every grant is checked against a direct compare of the timers, and every
-- mask against the timers it stands for.

const
  HALVES: 6;
  LIMIT: 8;
  MAX_VALUE: 15;
  NUM_BANKS: 2;
  NUM_SETS: 2;

type
  bank_t: 0..NUM_BANKS-1;
  value_t: 0..MAX_VALUE;
  wide_t: 0..31;
  bit_t: 0..LIMIT-1;
  half_t: 0..HALVES-1;
  slot_t: 0..2;
  set_t: 0..NUM_SETS-1;
  mask_t: array [bit_t] of boolean;
  cmd_t: enum { C_NONE, C_ACT, C_PRE, C_RD, C_RDA };

  bank_rec: record
    open: boolean;
    auto_pre: boolean;
    reopen: value_t;           -- tRC, tRP, auto-precharge
    reopen_written: value_t;
    pre: value_t;              -- tRAS, tRTP
    pre_written: value_t;
    rd: value_t;               -- tRCDRD
    close: value_t;            -- ACT + RAS + tRP after an auto-precharge
    reopen_mask: mask_t;       -- registered masks
    pre_mask: mask_t;
    rd_mask: mask_t;
    close_mask: mask_t;
  end;

var
  timing: set_t;
  banks: array [bank_t] of bank_rec;
  rrd: value_t;
  rrd_mask: mask_t;
  legal_ok: boolean;
  masks_ok: boolean;

-- Lengths in halves of the two timing sets
function length_rc(s: set_t): value_t; begin if s = 0 then return 10; else return 12; endif; end;
function length_ras(s: set_t): value_t; begin if s = 0 then return 6; else return 8; endif; end;
function length_rp(s: set_t): value_t; begin if s = 0 then return 3; else return 5; endif; end;
function length_rcd(s: set_t): value_t; begin if s = 0 then return 4; else return 6; endif; end;
function length_rtp(s: set_t): value_t; begin if s = 0 then return 2; else return 3; endif; end;
function length_rrd(s: set_t): value_t; begin if s = 0 then return 4; else return 2; endif; end;

function round_even(x: wide_t): wide_t;
begin
  if x % 2 = 1 then return x + 1; else return x; endif;
end;

-- value in the next cycle's time base, floored at zero
function next_base(x: wide_t): value_t;
begin
  if x > HALVES then return x - HALVES; else return 0; endif;
end;

function larger(a: value_t; b: value_t): value_t;
begin
  if a > b then return a; else return b; endif;
end;

-- direct mask of a value: bit k when expired by half k
function ready_by(x: value_t): mask_t;
var m: mask_t;
begin
  for k: bit_t do m[k] := x <= k; endfor;
  return m;
end;

-- mask of the counted-down value, from the present value and constants
function decay(x: value_t): mask_t;
var m: mask_t;
begin
  for k: bit_t do m[k] := x <= k + HALVES; endfor;
  return m;
end;

function both(a: mask_t; b: mask_t): mask_t;
var m: mask_t;
begin
  for k: bit_t do m[k] := a[k] & b[k]; endfor;
  return m;
end;

function all_set(): mask_t;
var m: mask_t;
begin
  for k: bit_t do m[k] := true; endfor;
  return m;
end;

function same(a: mask_t; b: mask_t): boolean;
begin
  return forall k: bit_t do a[k] = b[k] endforall;
end;

startstate
begin
  timing := 0;
  for b: bank_t do
    banks[b].open := false;
    banks[b].auto_pre := false;
    banks[b].reopen := 0;
    banks[b].reopen_written := 0;
    banks[b].pre := 0;
    banks[b].pre_written := 0;
    banks[b].rd := 0;
    banks[b].close := 0;
    banks[b].reopen_mask := all_set();
    banks[b].pre_mask := all_set();
    banks[b].rd_mask := all_set();
    banks[b].close_mask := all_set();
  endfor;
  rrd := 0;
  rrd_mask := all_set();
  legal_ok := true;
  masks_ok := true;
end;

-- the timing set is chosen once, before the first command
ruleset s: set_t do
rule "choose timing"
  timing = 0 & s != 0 & rrd = 0 & forall b: bank_t do !banks[b].open & banks[b].reopen = 0 endforall
==>
begin
  timing := s;
end;
endruleset;

ruleset cmd: cmd_t; bank: bank_t do
rule "clock"
  true
==>
var
  granted: boolean;
  half: half_t;
  slot: slot_t;
  act_t: value_t;
  direct: boolean;
  t_reopen: value_t;
  t_pre: value_t;
  next_banks: array [bank_t] of bank_rec;
  next_rrd: value_t;
  next_rrd_mask: mask_t;
  reopen_set: value_t;
  pre_set: value_t;
  reopen_write: boolean;
  pre_write: boolean;
  avail: mask_t;
begin
  -- G: earliest half or slot that the registered masks allow
  granted := false;
  half := 0;
  slot := 0;
  avail := both(banks[bank].reopen_mask, banks[bank].close_mask);
  switch cmd
  case C_ACT:
    for h: half_t do
      if !granted & h % 2 = 0 & !banks[bank].open & avail[h + 2] & rrd_mask[h + 2] then
        granted := true;
        half := h;
      endif;
    endfor;
  case C_PRE:
    for h: half_t do
      if !granted & banks[bank].pre_mask[h] then
        granted := true;
        half := h;
      endif;
    endfor;
  case C_RD, C_RDA:
    for s: slot_t do
      if !granted & banks[bank].open & banks[bank].rd_mask[2 * s] then
        granted := true;
        slot := s;
      endif;
    endfor;
  else
  endswitch;

  -- the grant against a direct compare of the timers
  t_reopen := larger(banks[bank].reopen, banks[bank].reopen_written);
  t_pre := larger(banks[bank].pre, banks[bank].pre_written);
  if granted then
    switch cmd
    case C_ACT:
      act_t := half + 2;
      direct := !banks[bank].open & t_reopen <= act_t & rrd <= act_t &
          (!banks[bank].auto_pre | banks[bank].close <= act_t);
    case C_PRE:
      direct := t_pre <= half;
    case C_RD, C_RDA:
      direct := banks[bank].open & banks[bank].rd <= 2 * slot;
    else
      direct := true;
    endswitch;
    if !direct then legal_ok := false; endif;
  endif;

  -- P: next values and masks, selected by the grant
  for b: bank_t do
    reopen_write := false;
    pre_write := false;
    reopen_set := 0;
    pre_set := 0;
    next_banks[b] := banks[b];
    next_banks[b].reopen := larger(next_base(banks[b].reopen), next_base(banks[b].reopen_written));
    next_banks[b].pre := larger(next_base(banks[b].pre), next_base(banks[b].pre_written));
    next_banks[b].rd := next_base(banks[b].rd);
    next_banks[b].close := next_base(banks[b].close);
    next_banks[b].rd_mask := decay(banks[b].rd);
    next_banks[b].close_mask := decay(banks[b].close);

    if granted & b = bank then
      switch cmd
      case C_ACT:
        reopen_write := true;
        reopen_set := next_base(half + 2 + length_rc(timing));
        pre_write := true;
        pre_set := next_base(half + 2 + length_ras(timing));
        next_banks[b].rd := next_base(half + 2 + length_rcd(timing));
        next_banks[b].rd_mask := ready_by(next_banks[b].rd);
        next_banks[b].close := next_base(half + 2 + length_ras(timing)
                                         + round_even(length_rp(timing)));
        next_banks[b].close_mask := ready_by(next_banks[b].close);
        next_banks[b].open := true;
        next_banks[b].auto_pre := false;
      case C_PRE:
        reopen_write := true;
        reopen_set := next_base(round_even(half + length_rp(timing)));
        next_banks[b].open := false;
      case C_RD:
        pre_write := true;
        pre_set := next_base(2 * slot + length_rtp(timing));
      case C_RDA:
        pre_write := true;
        pre_set := next_base(2 * slot + length_rtp(timing));
        reopen_write := true;
        reopen_set := next_base(2 * slot + length_rtp(timing) + round_even(length_rp(timing)));
        next_banks[b].open := false;
        next_banks[b].auto_pre := true;
      else
      endswitch;
    endif;

    if reopen_write then
      next_banks[b].reopen_written := reopen_set;
      next_banks[b].reopen_mask := both(both(decay(banks[b].reopen), decay(banks[b].reopen_written)),
                                        ready_by(reopen_set));
    else
      next_banks[b].reopen_written := 0;
      next_banks[b].reopen_mask := both(decay(banks[b].reopen), decay(banks[b].reopen_written));
    endif;
    if pre_write then
      next_banks[b].pre_written := pre_set;
      next_banks[b].pre_mask := both(both(decay(banks[b].pre), decay(banks[b].pre_written)),
                                     ready_by(pre_set));
    else
      next_banks[b].pre_written := 0;
      next_banks[b].pre_mask := both(decay(banks[b].pre), decay(banks[b].pre_written));
    endif;
    if !next_banks[b].auto_pre then
      next_banks[b].close_mask := all_set();
    endif;
  endfor;

  if granted & cmd = C_ACT then
    next_rrd := next_base(half + 2 + length_rrd(timing));
    next_rrd_mask := ready_by(next_rrd);
  else
    next_rrd := next_base(rrd);
    next_rrd_mask := decay(rrd);
  endif;

  banks := next_banks;
  rrd := next_rrd;
  rrd_mask := next_rrd_mask;

  -- every mask stands for its timers
  for b: bank_t do
    if !same(banks[b].reopen_mask,
             ready_by(larger(banks[b].reopen, banks[b].reopen_written)))
       | !same(banks[b].pre_mask, ready_by(larger(banks[b].pre, banks[b].pre_written)))
       | !same(banks[b].rd_mask, ready_by(banks[b].rd))
       | (banks[b].auto_pre & !same(banks[b].close_mask, ready_by(banks[b].close))) then
      masks_ok := false;
    endif;
  endfor;
  if !same(rrd_mask, ready_by(rrd)) then masks_ok := false; endif;
end;
endruleset;

invariant "no illegal grant"
  legal_ok;

invariant "masks match the timers"
  masks_ok;
