-- ============================================================================
-- nk_bank_pipe.m : home bank pipeline with its reservation table
-- ============================================================================

-- ---------------------------------------------------------------- sizes
-- A word is two one-bit halves. A whole-word write stores zeros, a narrow
-- write sets one half, SC stores ones and an AMO inverts both halves, so a
-- stale read or a lost merge always shows in the value.
const
  HARTS      : 2;
  WORDS      : 2;
  VALUES     : 2;
  HOLD_BOUND : 2;

-- ---------------------------------------------------------------- types
type
  hart_t       : scalarset(HARTS);
  word_t       : scalarset(WORDS);
  half_t       : 0 .. 1;
  value_t      : 0 .. VALUES - 1;
  hold_t       : 0 .. HOLD_BOUND + 1;
  op_t         : enum { OP_READ, OP_WRITE, OP_WRITE_HALF, OP_LR, OP_SC, OP_AMO };
  word_value_t : array [half_t] of value_t;

  request_t : record
    valid : boolean;
    op    : op_t;
    word  : word_t;
    half  : half_t;
    data  : value_t;
  end;

  modify_t : record
    valid     : boolean;
    hart      : hart_t;
    op        : op_t;
    word      : word_t;
    half      : half_t;
    data      : value_t;
    rdata     : word_value_t;
    sc_expect : boolean;
  end;

  writeback_t : record
    valid : boolean;
    word  : word_t;
    wdata : word_value_t;
  end;

  reservation_t : record
    valid : boolean;
    word  : word_t;
  end;

  table_t : array [hart_t] of reservation_t;

-- ---------------------------------------------------------------- state
var
  request     : array [hart_t] of request_t;
  head_valid  : boolean;
  head        : hart_t;
  head_hold   : hold_t;
  modify      : modify_t;
  writeback   : writeback_t;
  ram         : array [word_t] of word_value_t;
  reservation : table_t;

  -- Reference state, updated atomically in grant order
  golden    : array [word_t] of word_value_t;
  last_lr   : table_t;
  clean     : array [hart_t] of boolean;
  rival_won : array [hart_t] of boolean;

-- ---------------------------------------------------------------- operations
function is_rmw(op : op_t) : boolean;
begin
  return op = OP_WRITE_HALF | op = OP_SC | op = OP_AMO;
end;

function merge(op : op_t; half : half_t; data : value_t;
               old : word_value_t) : word_value_t;
var
  result : word_value_t;
begin
  result := old;
  switch op
  case OP_WRITE, OP_SC:
    result[0] := data;
    result[1] := data;
  case OP_WRITE_HALF:
    result[half] := data;
  case OP_AMO:
    for i : half_t do
      result[i] := (old[i] + data) % VALUES;
    endfor;
  else
    error "merge requested for an operation that does not write";
  endswitch;
  return result;
end;

-- ---------------------------------------------------------------- reservations
function holds(table : table_t; hart : hart_t; word : word_t) : boolean;
begin
  if table[hart].valid then
    return table[hart].word = word;
  endif;
  return false;
end;

procedure clear_word(var table : table_t; word : word_t);
begin
  for h : hart_t do
    if holds(table, h, word) then
      table[h].valid := false;
      undefine table[h].word;
    endif;
  endfor;
end;

-- Any SC drops its own hart's entry; a write of any kind drops every entry
-- of the word.
procedure apply_reservation(var table : table_t; hart : hart_t; op : op_t;
                            word : word_t; success : boolean);
begin
  switch op
  case OP_READ:
  case OP_LR:
    table[hart].valid := true;
    table[hart].word  := word;
  case OP_SC:
    table[hart].valid := false;
    undefine table[hart].word;
    if success then
      clear_word(table, word);
    endif;
  case OP_WRITE, OP_WRITE_HALF, OP_AMO:
    clear_word(table, word);
  else
    error "unknown operation at the reservation table";
  endswitch;
end;

-- ---------------------------------------------------------------- reset
startstate "reset"
begin
  for h : hart_t do
    undefine request[h];
    request[h].valid := false;
    reservation[h].valid := false;
    undefine reservation[h].word;
    clean[h] := false;
    last_lr[h].valid := false;
    undefine last_lr[h].word;
    rival_won[h] := false;
  endfor;
  head_valid := false;
  undefine head;
  undefine head_hold;
  undefine modify;
  modify.valid := false;
  undefine writeback;
  writeback.valid := false;
  for w : word_t do
    for i : half_t do
      ram[w][i]    := 0;
      golden[w][i] := 0;
    endfor;
  endfor;
end;

-- ---------------------------------------------------------------- requesters
ruleset h : hart_t; w : word_t do

  rule "read"
    !request[h].valid
  ==>
  begin
    request[h].valid := true;
    request[h].op    := OP_READ;
    request[h].word  := w;
    request[h].half  := 0;
    request[h].data  := 0;
  end;

  rule "load reserved"
    !request[h].valid
  ==>
  begin
    request[h].valid := true;
    request[h].op    := OP_LR;
    request[h].word  := w;
    request[h].half  := 0;
    request[h].data  := 0;
  end;

  rule "store conditional"
    !request[h].valid
  ==>
  begin
    request[h].valid := true;
    request[h].op    := OP_SC;
    request[h].word  := w;
    request[h].half  := 0;
    request[h].data  := VALUES - 1;
  end;

  rule "amo"
    !request[h].valid
  ==>
  begin
    request[h].valid := true;
    request[h].op    := OP_AMO;
    request[h].word  := w;
    request[h].half  := 0;
    request[h].data  := 1;
  end;

  rule "whole-word write"
    !request[h].valid
  ==>
  begin
    request[h].valid := true;
    request[h].op    := OP_WRITE;
    request[h].word  := w;
    request[h].half  := 0;
    request[h].data  := 0;
  end;

  ruleset x : half_t do
    rule "narrow write"
      !request[h].valid
    ==>
    begin
      request[h].valid := true;
      request[h].op    := OP_WRITE_HALF;
      request[h].word  := w;
      request[h].half  := x;
      request[h].data  := 1;
    end;
  endruleset;

endruleset;

-- ---------------------------------------------------------------- clock
-- The arbiter may pick any waiting hart (choice). The pick holds the bank
-- until it is granted, even while it waits for a read-modify-write of its
-- word, so a fair arbiter only has to rotate its picks.
ruleset choice : hart_t do
  rule "clock"
    head_valid
    | request[choice].valid
    | forall h : hart_t do !request[h].valid endforall
  ==>
  var
    port_busy      : boolean;
    success        : boolean;
    granted        : boolean;
    pick           : hart_t;
    next_modify    : modify_t;
    next_writeback : writeback_t;
  begin
    undefine next_modify;
    next_modify.valid := false;
    undefine next_writeback;
    next_writeback.valid := false;

    -- write back
    port_busy := writeback.valid;
    if writeback.valid then
      ram[writeback.word] := writeback.wdata;
    endif;

    -- modify
    if modify.valid then
      success := false;
      if modify.op = OP_SC then
        success := holds(reservation, modify.hart, modify.word);
        assert success = modify.sc_expect "SC outcome differs from grant order";
      endif;
      apply_reservation(reservation, modify.hart, modify.op, modify.word, success);
      if is_rmw(modify.op) & (modify.op != OP_SC | success) then
        next_writeback.valid := true;
        next_writeback.word  := modify.word;
        next_writeback.wdata := merge(modify.op, modify.half, modify.data,
                                      modify.rdata);
      endif;
    endif;

    -- pick
    if !head_valid & request[choice].valid then
      head_valid := true;
      head       := choice;
      head_hold  := 0;
    endif;

    -- grant
    granted := false;
    if head_valid then
      pick := head;
      if !port_busy
         & !(modify.valid & is_rmw(modify.op) & modify.word = request[pick].word) then
        granted := true;
      else
        head_hold := head_hold + 1;
        assert head_hold <= HOLD_BOUND "the picked request is held past the bound";
      endif;
    endif;

    if granted then
      assert !port_busy "two RAM accesses in one cycle";
      next_modify.valid := true;
      next_modify.hart  := pick;
      next_modify.op    := request[pick].op;
      next_modify.word  := request[pick].word;
      next_modify.half  := request[pick].half;
      next_modify.data  := request[pick].data;

      -- RAM access
      if request[pick].op = OP_WRITE then
        ram[request[pick].word] := merge(OP_WRITE, 0, request[pick].data,
                                         ram[request[pick].word]);
      else
        next_modify.rdata := ram[request[pick].word];
        assert ram[request[pick].word] = golden[request[pick].word]
          "a read misses an earlier write";
      endif;

      -- reference order
      next_modify.sc_expect := request[pick].op = OP_SC
                               & holds(last_lr, pick, request[pick].word)
                               & clean[pick];
      if next_modify.sc_expect then
        assert !rival_won[pick] "two racing SCs both succeeded";
        for h : hart_t do
          if h != pick & holds(last_lr, h, request[pick].word) then
            rival_won[h] := true;
          endif;
        endfor;
      endif;
      if request[pick].op = OP_LR then
        last_lr[pick].valid := true;
        last_lr[pick].word  := request[pick].word;
        clean[pick]         := true;
        rival_won[pick]     := false;
      endif;
      if request[pick].op = OP_SC then
        clean[pick] := false;
      endif;
      if request[pick].op = OP_WRITE | request[pick].op = OP_WRITE_HALF
         | request[pick].op = OP_AMO | next_modify.sc_expect then
        golden[request[pick].word] := merge(request[pick].op, request[pick].half,
                                            request[pick].data,
                                            golden[request[pick].word]);
        for h : hart_t do
          if holds(last_lr, h, request[pick].word) then
            clean[h] := false;
          endif;
        endfor;
      endif;

      undefine request[pick];
      request[pick].valid := false;
      head_valid := false;
      undefine head;
      undefine head_hold;
    endif;

    modify    := next_modify;
    writeback := next_writeback;
  end;
endruleset;

-- ---------------------------------------------------------------- invariants
invariant "no write is lost"
  forall w : word_t do
    (modify.valid & is_rmw(modify.op) & modify.word = w)
    | (writeback.valid & writeback.word = w)
    | ram[w] = golden[w]
  endforall;
