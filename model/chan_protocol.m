-- Channel command and return protocol

const
  BANKS: 2;
  ROWS: 2;
  WINDOW: 2;
  CAP: 3;
  TAGS: 4;
  MAX_OPS: 5;
  MAX_READS: 8;
  T_RCD: 2;
  T_RP: 1;
  T_RAS: 2;
  T_WR: 2;
  T_RFC: 2;
  T_REFI: 7;
  LAT: 2;
  PAUSE_LEN: 2;
  CLASSING: true;

  -- Decisions; model/run.sh flips each one and expects the model to fail
  HOLD_WRITES: true;
  PAIR_WRITE_EXEMPT: true;
  PAIR_READ_REREAD: false;
  ROOM_FOR_TWO: true;

type
  bank_t: 0..BANKS-1;
  row_t: 0..ROWS-1;
  kind_t: enum { K_RD, K_WR, K_PAUSE, K_END };
  op_t: record
    kind: kind_t;
    bank: bank_t;
    row: row_t;
    pair: boolean;
    reread_ok: boolean;
  end;
  win_cnt_t: 0..WINDOW;
  q_cnt_t: 0..CAP;
  hold_t: 0..CAP+1;
  ver_t: 0..3;
  tag_t: 0..TAGS-1;
  age_t: 0..LAT;
  flight_t: record
    tag: tag_t;
    age: age_t;
  end;
  expect_t: record
    tag: tag_t;
    bank: bank_t;
    row: row_t;
    reread: boolean;
    reread_ok: boolean;
    version: ver_t;
  end;
  bank_state_t: record
    open: boolean;
    row: row_t;
    since_act: 0..T_RAS;
    since_pre: 0..T_RP;
    since_wr: 0..T_WR;
  end;
  col_reg_t: record
    kind: kind_t;
    bank: bank_t;
    row: row_t;
    tag: tag_t;
    reread: boolean;
    reread_ok: boolean;
  end;
  pair_state_t: enum { PAIR_NONE, PAIR_FIRST, PAIR_PARTNER };
  ref_state_t: enum { R_IDLE, R_PREA };
  pause_state_t: enum { P_IDLE, P_COUNT };

var
  -- source
  remaining: 0..MAX_OPS;
  need_partner: boolean;
  partner_bank: bank_t;
  partner_row: row_t;
  pause_used: boolean;

  -- scheduler
  win: array [0..WINDOW-1] of op_t;
  win_cnt: win_cnt_t;
  banks: array [bank_t] of bank_state_t;
  since_ref: 0..T_RFC;
  tag: tag_t;
  pair_state: pair_state_t;
  broken: boolean;
  start_prea: boolean;
  closing: boolean;
  closed: boolean;
  ref_timer: 0..T_REFI;
  ref_due: boolean;
  ref_state: ref_state_t;
  pause_state: pause_state_t;
  pause_cnt: 0..PAUSE_LEN;
  ended: boolean;
  held: array [bank_t] of array [row_t] of hold_t;

  -- lanes in the current cycle
  row_used: boolean;
  row_all: boolean;
  row_bank: bank_t;
  col_used: boolean;
  col_bank: bank_t;
  rd_taken: boolean;

  -- column lane register
  col_valid: boolean;
  col_fresh: boolean;
  col: col_reg_t;

  -- array
  flight: array [0..CAP-1] of flight_t;
  flight_cnt: q_cnt_t;
  version: array [bank_t] of array [row_t] of ver_t;

  -- comparator
  expect: array [0..CAP-1] of expect_t;
  expect_cnt: q_cnt_t;
  class_busy: boolean;
  class_bank: bank_t;
  class_row: row_t;
  class_version: ver_t;
  rr_pending: boolean;
  issued: 0..MAX_READS;
  compared: 0..MAX_READS;

-- Helpers

function is_open(b: bank_t; r: row_t): boolean;
begin
  return banks[b].open & banks[b].row = r;
end;

-- The comparator counts a RD from the cycle after its handshake
function room(): boolean;
var
  free: 0..CAP+1;
begin
  free := CAP - expect_cnt;
  if rd_taken then
    free := free + 1;
  endif;
  if ROOM_FOR_TWO then
    return free >= 2;
  endif;
  return free >= 1;
end;

function drained(): boolean;
begin
  return expect_cnt = 0 & !class_busy;
end;

function quiet(): boolean;
begin
  return ref_due | ref_state != R_IDLE | pause_state != P_IDLE | ended | closing | start_prea;
end;

function is_access(k: kind_t): boolean;
begin
  return k = K_RD | k = K_WR;
end;

function hold_free(b: bank_t; r: row_t): boolean;
begin
  return !CLASSING | !HOLD_WRITES | held[b][r] = 0;
end;

-- Lane conflicts in one cycle

function row_lane_free(b: bank_t): boolean;
begin
  return !row_used & !(col_used & col_bank = b);
end;

function col_lane_free(b: bank_t): boolean;
begin
  return !col_used & !(row_used & (row_all | row_bank = b));
end;

-- Array side checks

procedure check_act(b: bank_t);
begin
  if banks[b].open then error "ACT to an open bank" endif;
  if banks[b].since_pre < T_RP then error "PRE to ACT below tRP" endif;
  if since_ref < T_RFC then error "REF to ACT below tRFC" endif;
  if pause_state = P_COUNT then error "ACT during a pause" endif;
  if pair_state != PAIR_NONE then error "ACT inside a pair" endif;
  if start_prea then error "ACT before the start PREA" endif;
  if closing then error "ACT after the test closed" endif;
end;

procedure check_pre(b: bank_t);
begin
  if banks[b].since_act < T_RAS then error "ACT to PRE below tRAS" endif;
  if banks[b].since_wr < T_WR then error "WR to PRE below tWR" endif;
  if since_ref < T_RFC then error "REF to PRE below tRFC" endif;
  if pair_state != PAIR_NONE then error "PRE inside a pair" endif;
  if col_valid & col.bank = b then error "PRE to a bank with a presented column command" endif;
  if start_prea then error "PRE before the start PREA" endif;
  if closing then error "PRE after the test closed" endif;
end;

procedure check_prea();
begin
  for b: bank_t do
    if banks[b].since_act < T_RAS then error "ACT to PREA below tRAS" endif;
    if banks[b].since_wr < T_WR then error "WR to PREA below tWR" endif;
  endfor;
  if since_ref < T_RFC then error "REF to PREA below tRFC" endif;
  if col_used | col_valid then error "PREA with a column command" endif;
  if pair_state != PAIR_NONE then error "PREA inside a pair" endif;
  if closed then error "PREA after the closing PREA" endif;
end;

procedure check_col(b: bank_t; r: row_t; rd: boolean);
begin
  if !is_open(b, r) then error "column command to a closed row" endif;
  if banks[b].since_act < T_RCD then error "ACT to column below tRCD" endif;
  if since_ref < T_RFC then error "REF to column below tRFC" endif;
  if row_used & (row_all | row_bank = b) then error "lanes collide" endif;
  if pause_state = P_COUNT then error "column command during a pause" endif;
  if rd & expect_cnt = CAP then error "read without credit" endif;
  if start_prea then error "column command before the start PREA" endif;
  if closing then error "column command after the test closed" endif;
end;

-- Lane bookkeeping

procedure use_row(b: bank_t; all: boolean);
begin
  row_used := true;
  row_all := all;
  row_bank := b;
end;

-- Column decisions load the lane register, presented from the next cycle

procedure decide_read(b: bank_t; r: row_t; rereading: boolean; can_reread: boolean);
begin
  if col_valid then error "column register overwritten" endif;
  col_valid := true;
  col_fresh := true;
  col.kind := K_RD;
  col.bank := b;
  col.row := r;
  col.tag := tag;
  col.reread := rereading;
  col.reread_ok := can_reread;
  tag := (tag + 1) % TAGS;
  if issued = MAX_READS then error "read budget too small" endif;
  issued := issued + 1;
  if !rereading then
    held[b][r] := held[b][r] + 1;
  endif;
end;

procedure decide_write(b: bank_t; r: row_t);
begin
  if col_valid then error "column register overwritten" endif;
  col_valid := true;
  col_fresh := true;
  col.kind := K_WR;
  col.bank := b;
  col.row := r;
  undefine col.tag;
  col.reread := false;
  col.reread_ok := false;
end;

procedure pop_window();
begin
  for i: 0..WINDOW-2 do
    win[i] := win[i+1];
  endfor;
  undefine win[WINDOW-1];
  win_cnt := win_cnt - 1;
end;

procedure decide_head();
begin
  if win[0].kind = K_RD then
    decide_read(win[0].bank, win[0].row, false, win[0].reread_ok);
  else
    decide_write(win[0].bank, win[0].row);
  endif;
  pop_window();
end;

procedure release(b: bank_t; r: row_t);
begin
  if held[b][r] = 0 then error "release without an unclassed read" endif;
  held[b][r] := held[b][r] - 1;
end;

-- Row lane target

function row_target_index(): 0..WINDOW;
var
  found: 0..WINDOW;
  stop: boolean;
  blocked: boolean;
  b: bank_t;
begin
  found := WINDOW;
  stop := false;
  blocked := false;
  for i: 0..WINDOW-1 do
    if !stop & i < win_cnt then
      if !is_access(win[i].kind) then
        stop := true;
      elsif !is_open(win[i].bank, win[i].row) then
        found := i;
        stop := true;
      endif;
    endif;
  endfor;
  if found < WINDOW then
    b := win[found].bank;
    for j: 0..WINDOW-1 do
      if j < found then
        if win[j].bank = b then
          blocked := true;
        endif;
      endif;
    endfor;
  endif;
  if blocked then
    return WINDOW;
  endif;
  return found;
end;

function rr_needs_row(): boolean;
begin
  return rr_pending & !is_open(class_bank, class_row);
end;

-- Source: the operation FIFO may stall at any cycle (lockstep)

ruleset k: kind_t; b: bank_t; r: row_t; p: boolean do
  rule "source emits an operation"
    remaining > 0 & win_cnt < WINDOW
    & (remaining > 1 | k = K_END)
    & (k != K_END | !need_partner)
    & (k != K_PAUSE | (!pause_used & !need_partner))
    & (!p | (is_access(k) & remaining > 2 & !need_partner))
    & (!need_partner | (is_access(k) & !(b = partner_bank & r != partner_row)))
    & (is_access(k) | (b = 0 & r = 0 & !p))
  ==>
  var
    same_word_pair: boolean;
  begin
    win[win_cnt].kind := k;
    if is_access(k) then
      win[win_cnt].bank := b;
      win[win_cnt].row := r;
      win[win_cnt].pair := p;
      win[win_cnt].reread_ok := true;
    else
      win[win_cnt].pair := false;
      win[win_cnt].reread_ok := false;
    endif;

    -- A read that opens a pair with a write to the same word is not re-read
    same_word_pair := need_partner & k = K_WR & b = partner_bank & r = partner_row;
    if same_word_pair & win_cnt > 0 & !PAIR_READ_REREAD then
      win[win_cnt-1].reread_ok := false;
    endif;

    win_cnt := win_cnt + 1;
    remaining := remaining - 1;
    if k = K_PAUSE then pause_used := true endif;
    need_partner := p;
    if p then
      partner_bank := b;
      partner_row := r;
    else
      undefine partner_bank;
      undefine partner_row;
    endif;
  endrule;
endruleset;

-- Row lane

function row_wanted(): boolean;
begin
  return !quiet() & pair_state = PAIR_NONE & !row_used
         & (rr_needs_row() | (!rr_pending & row_target_index() < WINDOW));
end;

function target_bank(): bank_t;
begin
  if rr_pending then
    return class_bank;
  else
    return win[row_target_index()].bank;
  endif;
end;

function target_row(): row_t;
begin
  if rr_pending then
    return class_row;
  else
    return win[row_target_index()].row;
  endif;
end;

rule "ACT for the window or a re-read"
  row_wanted()
  & !banks[target_bank()].open & banks[target_bank()].since_pre >= T_RP
  & since_ref >= T_RFC & row_lane_free(target_bank())
==>
var
  b: bank_t;
  r: row_t;
begin
  b := target_bank();
  r := target_row();
  check_act(b);
  banks[b].open := true;
  banks[b].row := r;
  banks[b].since_act := 0;
  use_row(b, false);
end;

rule "PRE for the window or a re-read"
  row_wanted()
  & banks[target_bank()].open & banks[target_bank()].since_act >= T_RAS
  & banks[target_bank()].since_wr >= T_WR & since_ref >= T_RFC
  & row_lane_free(target_bank())
  & !(col_valid & col.bank = target_bank())
==>
var
  b: bank_t;
begin
  b := target_bank();
  check_pre(b);
  banks[b].open := false;
  undefine banks[b].row;
  banks[b].since_pre := 0;
  use_row(b, false);
end;

-- Column lane decisions, legal from the next cycle on

rule "single RD or WR at the head"
  !quiet() & pair_state = PAIR_NONE & !rr_pending & win_cnt > 0 & !col_valid
  & is_access(win[0].kind)
  & !win[0].pair
  & is_open(win[0].bank, win[0].row)
  & banks[win[0].bank].since_act + 1 >= T_RCD & since_ref + 1 >= T_RFC
  & (win[0].kind = K_WR | room())
  & (win[0].kind = K_RD | hold_free(win[0].bank, win[0].row))
==>
begin
  decide_head();
end;

function pair_room(): boolean;
begin
  if win[0].kind = K_WR & win[1].kind = K_WR then
    return true;
  endif;
  if win[0].kind = K_RD & win[1].kind = K_RD then
    return room() & !rd_taken;
  endif;
  return room();
end;

rule "first command of a pair"
  !quiet() & pair_state = PAIR_NONE & !rr_pending & win_cnt = WINDOW & !col_valid
  & is_access(win[0].kind) & win[0].pair & is_access(win[1].kind)
  & is_open(win[0].bank, win[0].row) & is_open(win[1].bank, win[1].row)
  & banks[win[0].bank].since_act + 1 >= T_RCD
  & banks[win[1].bank].since_act + 2 >= T_RCD
  & since_ref + 1 >= T_RFC
  & pair_room()
  & (win[0].kind = K_RD | hold_free(win[0].bank, win[0].row))
  & (win[1].kind = K_RD | hold_free(win[1].bank, win[1].row))
==>
begin
  decide_head();
  pair_state := PAIR_FIRST;
end;

rule "re-read"
  rr_pending & !quiet() & pair_state = PAIR_NONE & !col_valid
  & is_open(class_bank, class_row)
  & banks[class_bank].since_act + 1 >= T_RCD & since_ref + 1 >= T_RFC
  & room()
==>
begin
  decide_read(class_bank, class_row, true, false);
  rr_pending := false;
end;

function partner_legal(): boolean;
begin
  if !is_open(col.bank, col.row) then
    return false;
  endif;
  if banks[col.bank].since_act < T_RCD | since_ref < T_RFC then
    return false;
  endif;
  if col.kind = K_RD then
    return expect_cnt < CAP;
  endif;
  return PAIR_WRITE_EXEMPT | hold_free(col.bank, col.row);
end;

-- Column handshake; the array may refuse in any cycle

rule "column handshake"
  col_valid & !col_fresh
==>
var
  b: bank_t;
  r: row_t;
begin
  b := col.bank;
  r := col.row;
  if pair_state = PAIR_PARTNER & !partner_legal() then
    error "pair split by the scheduler";
  endif;
  check_col(b, r, col.kind = K_RD);
  col_used := true;
  col_bank := b;
  if col.kind = K_RD then
    flight[flight_cnt].tag := col.tag;
    flight[flight_cnt].age := 0;
    flight_cnt := flight_cnt + 1;
    expect[expect_cnt].tag := col.tag;
    expect[expect_cnt].bank := b;
    expect[expect_cnt].row := r;
    expect[expect_cnt].reread := col.reread;
    expect[expect_cnt].reread_ok := col.reread_ok;
    expect[expect_cnt].version := version[b][r];
    expect_cnt := expect_cnt + 1;
    rd_taken := true;
    if col.reread then
      if version[b][r] != class_version then
        error "re-read sees a write made after the failing read";
      endif;
      release(b, r);
    endif;
  else
    banks[b].since_wr := 0;
    version[b][r] := (version[b][r] + 1) % 4;
  endif;
  col_valid := false;
  undefine col;

  -- Load the partner in the cycle its first is taken
  if pair_state = PAIR_FIRST then
    if win_cnt = 0 then error "pair partner missing" endif;
    if win[0].kind = K_WR & !PAIR_WRITE_EXEMPT & !hold_free(win[0].bank, win[0].row) then
      error "pair split by the scheduler";
    endif;
    decide_head();
    pair_state := PAIR_PARTNER;
  elsif pair_state = PAIR_PARTNER then
    pair_state := PAIR_NONE;
  endif;
end;

-- Refresh

rule "refresh PREA"
  ref_due & ref_state = R_IDLE & pause_state = P_IDLE & pair_state = PAIR_NONE
  & !ended & !closing & !start_prea & !col_valid
  & !row_used & !col_used & since_ref >= T_RFC
==>
var
  ok: boolean;
begin
  ok := true;
  for b: bank_t do
    if banks[b].since_act < T_RAS | banks[b].since_wr < T_WR then ok := false endif;
  endfor;
  if ok then
    check_prea();
    for b: bank_t do
      banks[b].open := false;
      undefine banks[b].row;
      banks[b].since_pre := 0;
    endfor;
    use_row(0, true);
    ref_state := R_PREA;
  endif;
end;

rule "refresh REF"
  ref_state = R_PREA & !row_used & !col_used & banks[0].since_pre >= T_RP
==>
begin
  for b: bank_t do
    if banks[b].open then error "REF with an open bank" endif;
    if banks[b].since_pre < T_RP then error "PREA to REF below tRP" endif;
  endfor;
  if closing then error "REF after the test closed" endif;
  if col_valid then error "REF with a column command" endif;
  use_row(0, true);
  since_ref := 0;
  ref_due := false;
  ref_timer := T_REFI;
  ref_state := R_IDLE;
end;

-- Pause and end

rule "pause PREA"
  win_cnt > 0 & win[0].kind = K_PAUSE & pause_state = P_IDLE
  & !ref_due & ref_state = R_IDLE & drained() & !rr_pending & !col_valid
  & !start_prea & !row_used & !col_used & since_ref >= T_RFC
==>
var
  ok: boolean;
begin
  ok := true;
  for b: bank_t do
    if banks[b].since_act < T_RAS | banks[b].since_wr < T_WR then ok := false endif;
  endfor;
  if ok then
    if expect_cnt != 0 | flight_cnt != 0 then error "pause before drain" endif;
    check_prea();
    for b: bank_t do
      banks[b].open := false;
      undefine banks[b].row;
      banks[b].since_pre := 0;
    endfor;
    use_row(0, true);
    pause_state := P_COUNT;
    pause_cnt := PAUSE_LEN;
  endif;
end;

rule "close the test"
  win_cnt > 0 & win[0].kind = K_END & !closing & drained() & !rr_pending
  & ref_state = R_IDLE & pair_state = PAIR_NONE & !col_valid & !start_prea
==>
begin
  closing := true;
end;

rule "closing PREA"
  closing & !closed & exists b: bank_t do banks[b].open endexists
  & !row_used & !col_used & since_ref >= T_RFC
  & forall b: bank_t do banks[b].since_act >= T_RAS & banks[b].since_wr >= T_WR endforall
==>
begin
  check_prea();
  for b: bank_t do
    banks[b].open := false;
    undefine banks[b].row;
    banks[b].since_pre := 0;
  endfor;
  use_row(0, true);
  closed := true;
end;

rule "end"
  closing & !ended & since_ref >= T_RFC
  & forall b: bank_t do !banks[b].open & banks[b].since_pre >= T_RP endforall
==>
begin
  if issued != compared then error "a read was not compared" endif;
  ended := true;
end;

-- The first command after reset is a PREA, because the array may hold open rows

rule "start PREA"
  start_prea & !row_used & !col_used & since_ref >= T_RFC
  & forall b: bank_t do banks[b].since_act >= T_RAS & banks[b].since_wr >= T_WR endforall
==>
begin
  check_prea();
  for b: bank_t do
    banks[b].open := false;
    undefine banks[b].row;
    banks[b].since_pre := 0;
  endfor;
  use_row(0, true);
  start_prea := false;
end;

-- Array returns and comparator

rule "read return"
  flight_cnt > 0 & flight[0].age = LAT
==>
begin
  if expect_cnt = 0 then error "return with no read outstanding" endif;
  if flight[0].tag != expect[0].tag then error "return out of order" endif;
  for i: 0..CAP-2 do
    flight[i] := flight[i+1];
  endfor;
  undefine flight[CAP-1];
  flight_cnt := flight_cnt - 1;
  if compared = MAX_READS then error "compare budget too small" endif;
  compared := compared + 1;
end;

ruleset fail: boolean do
  rule "compare"
    expect_cnt > flight_cnt
  ==>
  var
    e: expect_t;
  begin
    e := expect[0];
    for i: 0..CAP-2 do
      expect[i] := expect[i+1];
    endfor;
    undefine expect[CAP-1];
    expect_cnt := expect_cnt - 1;
    if e.reread then
      if !class_busy then error "re-read result with no word being classed" endif;
      class_busy := false;
      undefine class_bank;
      undefine class_row;
      undefine class_version;
    elsif fail & CLASSING & e.reread_ok & !class_busy then
      class_busy := true;
      class_bank := e.bank;
      class_row := e.row;
      class_version := e.version;
      rr_pending := true;
    else
      release(e.bank, e.row);
    endif;
  endrule;
endruleset;

-- Clock

rule "tick"
  !(flight_cnt > 0 & flight[0].age = LAT)
  & !(expect_cnt > flight_cnt)
==>
begin
  -- The array may split a pair, the scheduler never does
  if pair_state = PAIR_PARTNER & col_valid & !col_fresh then
    if !partner_legal() then
      error "pair split by the scheduler";
    endif;
    broken := true;
  endif;
  col_fresh := false;
  rd_taken := false;

  for b: bank_t do
    if banks[b].since_act < T_RAS then banks[b].since_act := banks[b].since_act + 1 endif;
    if banks[b].since_pre < T_RP then banks[b].since_pre := banks[b].since_pre + 1 endif;
    if banks[b].since_wr < T_WR then banks[b].since_wr := banks[b].since_wr + 1 endif;
  endfor;
  if since_ref < T_RFC then since_ref := since_ref + 1 endif;

  for i: 0..CAP-1 do
    if i < flight_cnt then flight[i].age := flight[i].age + 1 endif;
  endfor;

  if !ended & !ref_due then
    if ref_timer = 1 then
      ref_due := true;
      ref_timer := 0;
    else
      ref_timer := ref_timer - 1;
    endif;
  endif;

  if pause_state = P_COUNT then
    if pause_cnt = 1 then
      pause_state := P_IDLE;
      pause_cnt := 0;
      pop_window();
    else
      pause_cnt := pause_cnt - 1;
    endif;
  endif;

  row_used := false;
  row_all := false;
  undefine row_bank;
  col_used := false;
  undefine col_bank;
end;

ruleset open_banks: 0..BANKS do startstate
begin
  remaining := MAX_OPS;
  need_partner := false;
  undefine partner_bank;
  undefine partner_row;
  pause_used := false;
  undefine win;
  win_cnt := 0;
  for b: bank_t do
    if b < open_banks then
      banks[b].open := true;
      banks[b].row := 0;
    else
      banks[b].open := false;
      undefine banks[b].row;
    endif;
    banks[b].since_act := T_RAS;
    banks[b].since_pre := T_RP;
    banks[b].since_wr := T_WR;
    for r: row_t do
      held[b][r] := 0;
      version[b][r] := 0;
    endfor;
  endfor;
  since_ref := T_RFC;
  tag := 0;
  pair_state := PAIR_NONE;
  broken := false;
  start_prea := true;
  closing := false;
  closed := false;
  ref_timer := T_REFI;
  ref_due := false;
  ref_state := R_IDLE;
  pause_state := P_IDLE;
  pause_cnt := 0;
  ended := false;
  row_used := false;
  row_all := false;
  undefine row_bank;
  col_used := false;
  undefine col_bank;
  rd_taken := false;
  col_valid := false;
  col_fresh := false;
  undefine col;
  undefine flight;
  flight_cnt := 0;
  undefine expect;
  expect_cnt := 0;
  class_busy := false;
  undefine class_bank;
  undefine class_row;
  undefine class_version;
  rr_pending := false;
  issued := 0;
  compared := 0;
end;
endruleset;

-- Properties

invariant "every issued read compared exactly once at the end"
  ended -> (issued = compared & expect_cnt = 0 & flight_cnt = 0 & !col_valid);

invariant "every bank precharged and settled at the end"
  ended -> (since_ref >= T_RFC
            & forall b: bank_t do !banks[b].open & banks[b].since_pre >= T_RP endforall);

invariant "credits never exceeded"
  expect_cnt <= CAP & flight_cnt <= expect_cnt;

invariant "no row held open through a pause"
  pause_state = P_COUNT -> forall b: bank_t do !banks[b].open endforall;

invariant "hold table empty when drained"
  drained() & !rr_pending & !col_valid -> forall b: bank_t do forall r: row_t do held[b][r] = 0 endforall endforall;

liveness "the test ends"
  ended;
