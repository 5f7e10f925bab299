-- ============================================================================
-- nk_mesh_protocol.m : mesh request and response protocol model
-- ============================================================================

-- Two harts in two partitions send requests through their own NI and one
-- router to a single home bank. Requests and responses travel on separate
-- virtual networks with credits, and every flit moves on its own.

-- ---------------------------------------------------------------- sizes
const
  HARTS      : 2;
  STEPS      : 2;      -- program steps per hart between quiescent points
  TRACKERS   : 2;      -- tracker entries per NI
  RSP_FLITS  : 3;      -- response buffer per NI, in flits
  LOADS      : 2;      -- load table entries per core
  VC_DEPTH   : 1;      -- flits per VC buffer and credits per link VC
  HOME_QUEUE : 1;      -- whole requests per home partition queue
  RSP_QUEUE  : 1;      -- whole responses per home response queue
  PIPE_DEPTH : 2;      -- grants between bank arbitration and response

-- ---------------------------------------------------------------- types
type
  hart_t   : 0..HARTS-1;
  part_t   : 0..HARTS-1;
  vc_t     : 0..1;
  tag_t    : 0..TRACKERS-1;
  seq_t    : 0..STEPS;
  step_t   : 0..STEPS;
  flits_t  : 0..2;
  op_t     : enum { OP_LOAD, OP_LOAD_BLOCK, OP_STORE, OP_STORE_BLOCK,
                    OP_AMO, OP_LR, OP_SC };
  ghost_t  : enum { G_NONE, G_ISSUED, G_PERFORMED, G_DONE };
  entry_t  : enum { T_FREE, T_WAIT, T_DONE };

  packet_t : record
    src     : hart_t;
    op      : op_t;
    seq     : seq_t;
    tag     : tag_t;
    sc_fail : boolean;
  end;

  flit_t : record
    head : boolean;
    tail : boolean;
    pkt  : packet_t;
  end;

  flit_fifo_t : record
    count : 0..VC_DEPTH;
    slot  : array [0..VC_DEPTH-1] of flit_t;
  end;

  tracker_t : record
    state : entry_t;
    op    : op_t;
    seq   : seq_t;
    rcvd  : flits_t;
  end;

  home_entry_t : record
    pkt      : packet_t;
    received : flits_t;
  end;

  home_queue_t : record
    count : 0..HOME_QUEUE;
    slot  : array [0..HOME_QUEUE-1] of home_entry_t;
  end;

  rsp_queue_t : record
    count : 0..RSP_QUEUE;
    slot  : array [0..RSP_QUEUE-1] of packet_t;
  end;

  pipe_t : record
    count : 0..PIPE_DEPTH;
    slot  : array [0..PIPE_DEPTH-1] of packet_t;
  end;

  inject_queue_t : record
    count : 0..TRACKERS;
    slot  : array [0..TRACKERS-1] of packet_t;
  end;

-- ---------------------------------------------------------------- state
var
  -- configuration, both partitions on level 0 when set
  shared_vc     : boolean;

  -- cores
  core_step     : array [hart_t] of step_t;
  core_seq      : array [hart_t] of seq_t;
  core_loads    : array [hart_t] of 0..LOADS;
  core_stores   : array [hart_t] of 0..STEPS;
  core_atomic   : array [hart_t] of boolean;
  core_lr_valid : array [hart_t] of boolean;

  -- requester NIs
  ni_tracker    : array [hart_t] of array [tag_t] of tracker_t;
  ni_rsp_free   : array [hart_t] of 0..RSP_FLITS;
  ni_inject     : array [hart_t] of inject_queue_t;
  ni_sent       : array [hart_t] of flits_t;
  ni_credit     : array [hart_t] of array [vc_t] of 0..VC_DEPTH;
  ni_eject      : array [hart_t] of array [vc_t] of flit_fifo_t;

  -- router
  rtr_req_in    : array [hart_t] of array [vc_t] of flit_fifo_t;
  rtr_req_owner : array [vc_t] of record busy : boolean; src : hart_t; end;
  rtr_req_cred  : array [vc_t] of 0..VC_DEPTH;
  rtr_rsp_in    : array [vc_t] of flit_fifo_t;
  rtr_rsp_cred  : array [hart_t] of array [vc_t] of 0..VC_DEPTH;

  -- home NI and bank
  home_eject    : array [vc_t] of flit_fifo_t;
  home_queue    : array [part_t] of home_queue_t;
  home_pipe     : array [part_t] of pipe_t;
  home_rsp      : array [part_t] of rsp_queue_t;
  home_sent     : array [part_t] of flits_t;
  home_owner    : array [vc_t] of record busy : boolean; part : part_t; end;
  home_credit   : array [vc_t] of 0..VC_DEPTH;
  home_resv     : array [hart_t] of boolean;

  -- checking state
  ghost         : array [hart_t] of array [1..STEPS] of ghost_t;
  ghost_last    : array [hart_t] of seq_t;
  ghost_clean   : array [hart_t] of boolean;

-- ---------------------------------------------------------------- helpers
function level(p : part_t) : vc_t;
begin
  if shared_vc then
    return 0;
  endif;
  return p;
end;

function req_flits(o : op_t) : flits_t;
begin
  if o = OP_STORE_BLOCK then
    return 2;
  endif;
  return 1;
end;

function rsp_flits(o : op_t) : flits_t;
begin
  if o = OP_LOAD_BLOCK then
    return 2;
  endif;
  return 1;
end;

function is_load(o : op_t) : boolean;
begin
  return o = OP_LOAD | o = OP_LOAD_BLOCK;
end;

function is_store(o : op_t) : boolean;
begin
  return o = OP_STORE | o = OP_STORE_BLOCK;
end;

function is_atomic(o : op_t) : boolean;
begin
  return o = OP_AMO | o = OP_LR | o = OP_SC;
end;

function writes_word(o : op_t) : boolean;
begin
  return o = OP_STORE | o = OP_STORE_BLOCK | o = OP_AMO;
end;

procedure fifo_push(var q : flit_fifo_t; f : flit_t);
begin
  assert q.count < VC_DEPTH "flit sent into a full VC buffer";
  q.slot[q.count] := f;
  q.count := q.count + 1;
end;

procedure fifo_pop(var q : flit_fifo_t);
begin
  for i : 0..VC_DEPTH-1 do
    if i + 1 < q.count then
      q.slot[i] := q.slot[i + 1];
    endif;
  endfor;
  q.count := q.count - 1;
  undefine q.slot[q.count];
end;

function free_tag(h : hart_t) : boolean;
begin
  for t : tag_t do
    if ni_tracker[h][t].state = T_FREE then
      return true;
    endif;
  endfor;
  return false;
end;

function first_free_tag(h : hart_t) : tag_t;
begin
  for t : tag_t do
    if ni_tracker[h][t].state = T_FREE then
      return t;
    endif;
  endfor;
  error "no free tracker entry";
end;

-- ---------------------------------------------------------------- reset state
procedure reset_all();
begin
  for h : hart_t do
    core_step[h]     := 0;
    core_seq[h]      := 0;
    core_loads[h]    := 0;
    core_stores[h]   := 0;
    core_atomic[h]   := false;
    core_lr_valid[h] := false;
    for t : tag_t do
      ni_tracker[h][t].state := T_FREE;
      undefine ni_tracker[h][t].op;
      undefine ni_tracker[h][t].seq;
      ni_tracker[h][t].rcvd := 0;
    endfor;
    ni_rsp_free[h] := RSP_FLITS;
    ni_inject[h].count := 0;
    undefine ni_inject[h].slot;
    ni_sent[h] := 0;
    for v : vc_t do
      ni_credit[h][v] := VC_DEPTH;
      ni_eject[h][v].count := 0;
      undefine ni_eject[h][v].slot;
      rtr_req_in[h][v].count := 0;
      undefine rtr_req_in[h][v].slot;
      rtr_rsp_cred[h][v] := VC_DEPTH;
    endfor;
    home_resv[h] := false;
    for s : 1..STEPS do
      ghost[h][s] := G_NONE;
    endfor;
    ghost_last[h]  := 0;
    ghost_clean[h] := false;
  endfor;
  for v : vc_t do
    rtr_req_owner[v].busy := false;
    undefine rtr_req_owner[v].src;
    rtr_req_cred[v] := VC_DEPTH;
    rtr_rsp_in[v].count := 0;
    undefine rtr_rsp_in[v].slot;
    home_eject[v].count := 0;
    undefine home_eject[v].slot;
    home_owner[v].busy := false;
    undefine home_owner[v].part;
    home_credit[v] := VC_DEPTH;
  endfor;
  for p : part_t do
    home_queue[p].count := 0;
    undefine home_queue[p].slot;
    home_pipe[p].count := 0;
    undefine home_pipe[p].slot;
    home_rsp[p].count := 0;
    undefine home_rsp[p].slot;
    home_sent[p] := 0;
  endfor;
end;

ruleset shared : boolean do
  startstate "reset"
  begin
    shared_vc := shared;
    reset_all();
  end;
endruleset;

-- ---------------------------------------------------------------- core issue
-- A request is accepted by the NI only with a free tracker entry and room in
-- the response buffer for the whole response.
ruleset h : hart_t; o : op_t do
  rule "core issues a request"
    core_step[h] < STEPS
    & !core_atomic[h]
    & free_tag(h)
    & ni_rsp_free[h] >= rsp_flits(o)
    & (!is_load(o) | core_loads[h] < LOADS)
    & (!is_atomic(o) | (core_loads[h] = 0 & core_stores[h] = 0))
    & (o != OP_SC | core_lr_valid[h])
  ==>
  var
    t : tag_t;
    p : packet_t;
  begin
    t := first_free_tag(h);
    core_step[h] := core_step[h] + 1;
    core_seq[h]  := core_seq[h] + 1;

    ni_tracker[h][t].state := T_WAIT;
    ni_tracker[h][t].op    := o;
    ni_tracker[h][t].seq   := core_seq[h];
    ni_tracker[h][t].rcvd  := 0;
    ni_rsp_free[h] := ni_rsp_free[h] - rsp_flits(o);

    p.src     := h;
    p.op      := o;
    p.seq     := core_seq[h];
    p.tag     := t;
    p.sc_fail := false;
    ni_inject[h].slot[ni_inject[h].count] := p;
    ni_inject[h].count := ni_inject[h].count + 1;

    if is_load(o) then
      core_loads[h] := core_loads[h] + 1;
    elsif is_store(o) then
      core_stores[h] := core_stores[h] + 1;
    else
      core_atomic[h] := true;
    endif;
    if o = OP_LR then
      core_lr_valid[h] := true;
    elsif o = OP_SC then
      core_lr_valid[h] := false;
    endif;

    ghost[h][core_seq[h]] := G_ISSUED;
  endrule;
endruleset;

-- ---------------------------------------------------------------- fence
ruleset h : hart_t do
  rule "core completes a fence"
    core_step[h] < STEPS
    & !core_atomic[h]
    & core_loads[h] = 0
    & core_stores[h] = 0
  ==>
  begin
    for s : 1..STEPS do
      if s <= core_seq[h] then
        assert ghost[h][s] = G_DONE "fence completed before an older access";
      endif;
    endfor;
    core_step[h] := core_step[h] + 1;
  endrule;
endruleset;

-- ---------------------------------------------------------------- request injection
-- Requests leave the NI in issue order, one flit per credit.
ruleset h : hart_t do
  rule "NI injects a request flit"
    ni_inject[h].count > 0
    & ni_credit[h][level(h)] > 0
  ==>
  var
    f : flit_t;
    n : flits_t;
  begin
    n      := req_flits(ni_inject[h].slot[0].op);
    f.pkt  := ni_inject[h].slot[0];
    f.head := ni_sent[h] = 0;
    f.tail := ni_sent[h] + 1 = n;
    fifo_push(rtr_req_in[h][level(h)], f);
    ni_credit[h][level(h)] := ni_credit[h][level(h)] - 1;
    if f.tail then
      ni_sent[h] := 0;
      for i : 0..TRACKERS-1 do
        if i + 1 < ni_inject[h].count then
          ni_inject[h].slot[i] := ni_inject[h].slot[i + 1];
        endif;
      endfor;
      ni_inject[h].count := ni_inject[h].count - 1;
      undefine ni_inject[h].slot[ni_inject[h].count];
    else
      ni_sent[h] := ni_sent[h] + 1;
    endif;
  endrule;
endruleset;

-- ---------------------------------------------------------------- router, request vnet
-- An output VC is held by one input from head to tail.
ruleset h : hart_t; v : vc_t do
  rule "router forwards a request flit"
    rtr_req_in[h][v].count > 0
    & rtr_req_cred[v] > 0
    & (rtr_req_owner[v].busy -> rtr_req_owner[v].src = h)
    & (!rtr_req_owner[v].busy -> rtr_req_in[h][v].slot[0].head)
  ==>
  var
    f : flit_t;
  begin
    f := rtr_req_in[h][v].slot[0];
    fifo_pop(rtr_req_in[h][v]);
    ni_credit[h][v] := ni_credit[h][v] + 1;
    fifo_push(home_eject[v], f);
    rtr_req_cred[v] := rtr_req_cred[v] - 1;
    if f.tail then
      rtr_req_owner[v].busy := false;
      undefine rtr_req_owner[v].src;
    else
      rtr_req_owner[v].busy := true;
      rtr_req_owner[v].src  := h;
    endif;
  endrule;
endruleset;

-- ---------------------------------------------------------------- home, request sort
ruleset v : vc_t do
  rule "home sorts a request flit into its partition queue"
    home_eject[v].count > 0
    & (home_eject[v].slot[0].head
       -> home_queue[home_eject[v].slot[0].pkt.src].count < HOME_QUEUE)
  ==>
  var
    f : flit_t;
    p : part_t;
    n : 0..HOME_QUEUE;
  begin
    f := home_eject[v].slot[0];
    p := f.pkt.src;
    assert level(p) = v "request on the wrong VC level";
    fifo_pop(home_eject[v]);
    rtr_req_cred[v] := rtr_req_cred[v] + 1;
    if f.head then
      n := home_queue[p].count;
      home_queue[p].slot[n].pkt      := f.pkt;
      home_queue[p].slot[n].received := 1;
      home_queue[p].count := n + 1;
    else
      n := home_queue[p].count;
      assert n > 0 "body flit without a head";
      assert home_queue[p].slot[n - 1].pkt = f.pkt "flits of two packets interleaved";
      assert home_queue[p].slot[n - 1].received < req_flits(f.pkt.op) "extra flit";
      home_queue[p].slot[n - 1].received := home_queue[p].slot[n - 1].received + 1;
    endif;
  endrule;
endruleset;

-- ---------------------------------------------------------------- home, bank
-- The bank grants the head of a partition queue only while the response queue
-- has room for it and for every grant still in the bank pipeline.
ruleset p : part_t do
  rule "bank grants and performs a request"
    home_queue[p].count > 0
    & home_queue[p].slot[0].received = req_flits(home_queue[p].slot[0].pkt.op)
    & home_rsp[p].count + home_pipe[p].count < RSP_QUEUE
  ==>
  var
    r : packet_t;
    h : hart_t;
  begin
    r := home_queue[p].slot[0].pkt;
    h := r.src;
    for i : 0..HOME_QUEUE-1 do
      if i + 1 < home_queue[p].count then
        home_queue[p].slot[i] := home_queue[p].slot[i + 1];
      endif;
    endfor;
    home_queue[p].count := home_queue[p].count - 1;
    undefine home_queue[p].slot[home_queue[p].count];

    -- order and uniqueness
    assert ghost[h][r.seq] = G_ISSUED "request performed twice or never issued";
    assert r.seq = ghost_last[h] + 1 "requests of one hart to one bank out of order";
    ghost[h][r.seq] := G_PERFORMED;
    ghost_last[h]   := r.seq;

    -- reservations
    if r.op = OP_LR then
      home_resv[h]   := true;
      ghost_clean[h] := true;
    elsif r.op = OP_SC then
      r.sc_fail := !home_resv[h];
      assert home_resv[h] = ghost_clean[h] "reservation disagrees with the write history";
      if home_resv[h] then
        for k : hart_t do
          home_resv[k]   := false;
          ghost_clean[k] := false;
        endfor;
      endif;
      home_resv[h]   := false;
      ghost_clean[h] := false;
    elsif writes_word(r.op) then
      for k : hart_t do
        home_resv[k]   := false;
        ghost_clean[k] := false;
      endfor;
    endif;

    assert home_pipe[p].count < PIPE_DEPTH "bank pipeline overflow";
    home_pipe[p].slot[home_pipe[p].count] := r;
    home_pipe[p].count := home_pipe[p].count + 1;
  endrule;

  rule "bank returns a response"
    home_pipe[p].count > 0
  ==>
  begin
    assert home_rsp[p].count < RSP_QUEUE "response queue overflow";
    home_rsp[p].slot[home_rsp[p].count] := home_pipe[p].slot[0];
    home_rsp[p].count := home_rsp[p].count + 1;
    for i : 0..PIPE_DEPTH-1 do
      if i + 1 < home_pipe[p].count then
        home_pipe[p].slot[i] := home_pipe[p].slot[i + 1];
      endif;
    endfor;
    home_pipe[p].count := home_pipe[p].count - 1;
    undefine home_pipe[p].slot[home_pipe[p].count];
  endrule;
endruleset;

-- ---------------------------------------------------------------- home, response injection
-- Responses of different VCs may interleave on the link flit by flit, and a
-- VC carries one packet at a time.
ruleset p : part_t do
  rule "home injects a response flit"
    home_rsp[p].count > 0
    & home_credit[level(p)] > 0
    & (home_owner[level(p)].busy -> home_owner[level(p)].part = p)
    & (home_sent[p] > 0 -> home_owner[level(p)].busy)
  ==>
  var
    f : flit_t;
    v : vc_t;
  begin
    v      := level(p);
    f.pkt  := home_rsp[p].slot[0];
    f.head := home_sent[p] = 0;
    f.tail := home_sent[p] + 1 = rsp_flits(f.pkt.op);
    fifo_push(rtr_rsp_in[v], f);
    home_credit[v] := home_credit[v] - 1;
    if f.tail then
      home_sent[p] := 0;
      home_owner[v].busy := false;
      undefine home_owner[v].part;
      for i : 0..RSP_QUEUE-1 do
        if i + 1 < home_rsp[p].count then
          home_rsp[p].slot[i] := home_rsp[p].slot[i + 1];
        endif;
      endfor;
      home_rsp[p].count := home_rsp[p].count - 1;
      undefine home_rsp[p].slot[home_rsp[p].count];
    else
      home_sent[p] := home_sent[p] + 1;
      home_owner[v].busy := true;
      home_owner[v].part := p;
    endif;
  endrule;
endruleset;

-- ---------------------------------------------------------------- router, response vnet
ruleset v : vc_t do
  rule "router forwards a response flit"
    rtr_rsp_in[v].count > 0
    & rtr_rsp_cred[rtr_rsp_in[v].slot[0].pkt.src][v] > 0
  ==>
  var
    f : flit_t;
    h : hart_t;
  begin
    f := rtr_rsp_in[v].slot[0];
    h := f.pkt.src;
    fifo_pop(rtr_rsp_in[v]);
    home_credit[v] := home_credit[v] + 1;
    fifo_push(ni_eject[h][v], f);
    rtr_rsp_cred[h][v] := rtr_rsp_cred[h][v] - 1;
  endrule;
endruleset;

-- ---------------------------------------------------------------- requester, response intake
-- A response flit always has reserved room. The rule therefore has no guard
-- on space, and a flit without its reservation is an error.
ruleset h : hart_t; v : vc_t do
  rule "NI moves a response flit into the response buffer"
    ni_eject[h][v].count > 0
  ==>
  var
    f : flit_t;
    t : tag_t;
  begin
    f := ni_eject[h][v].slot[0];
    t := f.pkt.tag;
    fifo_pop(ni_eject[h][v]);
    rtr_rsp_cred[h][v] := rtr_rsp_cred[h][v] + 1;

    assert ni_tracker[h][t].state = T_WAIT "response for an entry that is not waiting";
    assert ni_tracker[h][t].seq = f.pkt.seq "response for another request";
    assert ni_tracker[h][t].rcvd < rsp_flits(ni_tracker[h][t].op) "response larger than its reservation";
    assert f.head = (ni_tracker[h][t].rcvd = 0) "head flit out of place";
    ni_tracker[h][t].rcvd := ni_tracker[h][t].rcvd + 1;
    if f.tail then
      assert ni_tracker[h][t].rcvd = rsp_flits(ni_tracker[h][t].op) "short response";
      ni_tracker[h][t].state := T_DONE;
    endif;
  endrule;
endruleset;

-- ---------------------------------------------------------------- requester, delivery
-- The tracker entry and its reservation are released only when the response
-- has been handed to the tile port.
ruleset h : hart_t; t : tag_t do
  rule "NI delivers a response to the core"
    ni_tracker[h][t].state = T_DONE
  ==>
  var
    o : op_t;
    s : seq_t;
  begin
    o := ni_tracker[h][t].op;
    s := ni_tracker[h][t].seq;
    assert ghost[h][s] = G_PERFORMED "response before the access was performed";
    ghost[h][s] := G_DONE;

    if is_load(o) then
      core_loads[h] := core_loads[h] - 1;
    elsif is_store(o) then
      core_stores[h] := core_stores[h] - 1;
    else
      core_atomic[h] := false;
    endif;

    ni_rsp_free[h] := ni_rsp_free[h] + rsp_flits(o);
    ni_tracker[h][t].state := T_FREE;
    undefine ni_tracker[h][t].op;
    undefine ni_tracker[h][t].seq;
    ni_tracker[h][t].rcvd := 0;
  endrule;
endruleset;

-- ---------------------------------------------------------------- quiescence
function quiet() : boolean;
begin
  for h : hart_t do
    if core_step[h] != STEPS then
      return false;
    endif;
    for t : tag_t do
      if ni_tracker[h][t].state != T_FREE then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

-- Every program ends here and starts over, so a state with no enabled rule
-- is a deadlock. Every other rule issues a request or moves a flit, message
-- or response one step toward its end, so no cycle avoids this rule and the
-- deadlock check also rules out livelock.
rule "programs finish and restart"
  quiet()
==>
begin
  for h : hart_t do
    for s : 1..STEPS do
      if s <= core_seq[h] then
        assert ghost[h][s] = G_DONE "request lost";
      else
        assert ghost[h][s] = G_NONE "request appeared from nowhere";
      endif;
    endfor;
    assert ni_inject[h].count = 0 "request left in the NI";
    assert ni_rsp_free[h] = RSP_FLITS "response reservation leaked";
    for v : vc_t do
      assert ni_credit[h][v] = VC_DEPTH "credit lost";
      assert ni_eject[h][v].count = 0 "flit left at the requester";
    endfor;
  endfor;
  for p : part_t do
    assert home_queue[p].count = 0 & home_pipe[p].count = 0 & home_rsp[p].count = 0
      "request or response left at the home";
  endfor;
  reset_all();
endrule;

-- ---------------------------------------------------------------- properties
invariant "credits match buffer occupancy"
  forall v : vc_t do
    home_credit[v] + rtr_rsp_in[v].count = VC_DEPTH
    & rtr_req_cred[v] + home_eject[v].count = VC_DEPTH
    & forall h : hart_t do
        ni_credit[h][v] + rtr_req_in[h][v].count = VC_DEPTH
        & rtr_rsp_cred[h][v] + ni_eject[h][v].count = VC_DEPTH
      endforall
  endforall;

function reserved(h : hart_t) : 0..RSP_FLITS * TRACKERS;
var
  n : 0..RSP_FLITS * TRACKERS;
begin
  n := 0;
  for t : tag_t do
    if ni_tracker[h][t].state != T_FREE then
      n := n + rsp_flits(ni_tracker[h][t].op);
    endif;
  endfor;
  return n;
end;

invariant "reserved response space matches the tracker"
  forall h : hart_t do
    ni_rsp_free[h] + reserved(h) = RSP_FLITS
  endforall;

invariant "a reservation implies no write since its LR"
  forall h : hart_t do
    home_resv[h] -> ghost_clean[h]
  endforall;
