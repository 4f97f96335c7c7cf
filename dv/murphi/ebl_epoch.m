-- ============================================================================
-- ebl_epoch.m : epoch counts, lookup pipeline and tags, per cycle
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  -- Cycles after an epoch flip during which no non-current count is read.
  -- Zero reproduces the missed count.
  SETTLE_CYCLES   : 2;

  -- An invalidation clear wins over a walk install of the same entry in the
  -- same cycle.
  FIX_CLEAR_WINS  : true;

  -- A head retired before its translation returns cancels its lookup stages
  -- and miss-buffer entry in the same cycle.
  FIX_CANCEL      : true;

  -- A function takes an internal tag only if one stays free for every other
  -- function that holds none. Quarantined tags count as held by their issuer.
  FIX_INT_CAP     : true;

  -- After rst_n every tag starts in quarantine and no AXI address is accepted
  -- until the quarantine ends.
  FIX_RESET_QUAR  : true;

  NUM_DESC        : 2;
  NUM_DTAG        : 2;
  NUM_ITAG        : 2;
  NUM_MB          : 2;
  NUM_REQ         : 2;
  NUM_INV         : 2;
  QUOTA           : 2;

  -- One tick stands for the completion timeout T. The link partner answers
  -- within LATE_BOUND ticks of issue, and quarantine ends QUAR_TICKS after.
  TIMEOUT         : 1;
  LATE_BOUND      : 2;
  QUAR_TICKS      : 3;

-- ============================================================================
-- Types
-- ============================================================================

type
  func_t      : 0..1;
  desc_idx_t  : 0..NUM_DESC-1;
  dtag_idx_t  : 0..NUM_DTAG-1;
  itag_idx_t  : 0..NUM_ITAG-1;
  mb_idx_t    : 0..NUM_MB-1;
  req_t       : 1..NUM_REQ;
  req_cnt_t   : 0..NUM_REQ;
  ver_t       : 0..NUM_INV;
  epoch_t     : 0..1;
  count_t     : 0..NUM_DESC;
  age_t       : 0..TIMEOUT;
  tag_age_t   : 0..QUAR_TICKS;
  pend_age_t  : 0..LATE_BOUND;
  settle_t    : 0..SETTLE_CYCLES;
  ring_ptr_t  : 0..NUM_INV+1;
  order_len_t : 0..QUOTA;
  order_pos_t : 0..QUOTA-1;
  gen_t       : 0..1;
  grant_t     : 0..2;

  desc_state_t : enum { DS_FREE, DS_QUEUED, DS_LOOKUP, DS_PARKED, DS_RESULT,
                        DS_XLATED, DS_FAULT, DS_ISSUED, DS_COMPLETE };
  walk_state_t : enum { W_IDLE, W_NEED_TAG, W_WAIT, W_DELIVER };
  tag_state_t  : enum { T_FREE, T_BUSY, T_QUAR };

  event_t : enum { EV_NONE, EV_REQ_F0, EV_REQ_F1, EV_CMD,
                   EV_CPL_D0, EV_CPL_D1, EV_BAD_D0, EV_BAD_D1,
                   EV_CPL_I0_OLD, EV_CPL_I0_NEW, EV_CPL_I1_OLD, EV_CPL_I1_NEW,
                   EV_FLR, EV_RST };

  desc_t : record
    state   : desc_state_t;
    func    : func_t;
    req     : req_t;
    age     : age_t;
    ver     : ver_t;
    epoch   : epoch_t;
    counted : boolean;
    tag     : dtag_idx_t;
    slverr  : boolean;
  end;

  order_t : record
    len  : order_len_t;
    slot : array [order_pos_t] of desc_idx_t;
  end;

  stage_t : record
    valid : boolean;
    desc  : desc_idx_t;
    req   : req_t;
    func  : func_t;
    hit   : boolean;
    ver   : ver_t;
    epoch : epoch_t;
  end;

  mb_t : record
    valid : boolean;
    desc  : desc_idx_t;
    req   : req_t;
    func  : func_t;
  end;

  walk_t : record
    state : walk_state_t;
    stale : boolean;
    tag   : itag_idx_t;
    ver   : ver_t;
    fault : boolean;
  end;

  tlb_t : record
    valid : boolean;
    ver   : ver_t;
  end;

  dtag_t : record
    state : tag_state_t;
    desc  : desc_idx_t;
    age   : tag_age_t;
  end;

  itag_t : record
    state : tag_state_t;
    func  : func_t;
    age   : tag_age_t;
  end;

  -- everything rst_n clears
  block_t : record
    desc       : array [desc_idx_t] of desc_t;
    order      : array [func_t] of order_t;
    l1         : stage_t;
    l2         : stage_t;
    mb         : array [mb_idx_t] of mb_t;
    walk       : array [func_t] of walk_t;
    tlb        : array [func_t] of tlb_t;
    epoch      : epoch_t;
    count      : array [epoch_t] of count_t;
    settle     : settle_t;
    ring_head  : ring_ptr_t;
    dtag       : array [dtag_idx_t] of dtag_t;
    itag       : array [itag_idx_t] of itag_t;
    reset_hold : boolean;
  end;

  -- a request at the host whose completion can still arrive
  pend_t : record
    valid : boolean;
    gen   : gen_t;
    age   : pend_age_t;
    ver   : ver_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  blk        : block_t;

  -- host and link partner
  pend_d     : array [dtag_idx_t] of pend_t;
  pend_i     : array [itag_idx_t] of pend_t;
  gen_d      : array [dtag_idx_t] of gen_t;
  gen_i      : array [itag_idx_t] of gen_t;
  pte_ver    : ver_t;
  ring_tail  : ring_ptr_t;
  wait_done  : boolean;

  -- engines and scenario budget
  next_req   : req_cnt_t;
  open_req   : array [req_t] of boolean;
  last_resp  : array [func_t] of req_cnt_t;
  flr_left   : boolean;
  rst_left   : boolean;
  bad_left   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function pre_issue(s : desc_state_t) : boolean;
begin
  return s = DS_QUEUED | s = DS_LOOKUP | s = DS_PARKED | s = DS_RESULT
       | s = DS_XLATED | s = DS_FAULT;
end;

-- position of the function's oldest request that has not issued, or QUOTA
function head_pos(b : block_t; f : func_t) : 0..QUOTA;
begin
  for p : order_pos_t do
    if p < b.order[f].len then
      if pre_issue(b.desc[b.order[f].slot[p]].state) then
        return p;
      end;
    end;
  end;
  return QUOTA;
end;

function head_ready(b : block_t; f : func_t) : boolean;
var p : 0..QUOTA;
begin
  p := head_pos(b, f);
  if p = QUOTA then
    return false;
  end;
  return b.desc[b.order[f].slot[p]].state = DS_XLATED;
end;

function itags_held(b : block_t; f : func_t) : 0..NUM_ITAG;
var n : 0..NUM_ITAG;
begin
  n := 0;
  for t : itag_idx_t do
    if b.itag[t].state != T_FREE then
      if !isundefined(b.itag[t].func) then
        if b.itag[t].func = f then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function itags_free(b : block_t) : 0..NUM_ITAG;
var n : 0..NUM_ITAG;
begin
  n := 0;
  for t : itag_idx_t do
    if b.itag[t].state = T_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Taking one more tag leaves one for every other function that holds none.
function itag_allowed(b : block_t; f : func_t) : boolean;
var others : 0..1;
begin
  others := 0;
  for g : func_t do
    if g != f & itags_held(b, g) = 0 then
      others := others + 1;
    end;
  end;
  return itags_free(b) > others;
end;

function stage_names(s : stage_t; d : desc_idx_t) : boolean;
begin
  return s.valid & s.desc = d;
end;

procedure clear_stage(var s : stage_t);
begin
  s.valid := false;
  undefine s.desc;
  undefine s.req;
  undefine s.func;
  undefine s.hit;
  undefine s.ver;
  undefine s.epoch;
end;

procedure clear_mb(var m : mb_t);
begin
  m.valid := false;
  undefine m.desc;
  undefine m.req;
  undefine m.func;
end;

procedure clear_desc(var d : desc_t);
begin
  d.state := DS_FREE;
  undefine d.func;
  undefine d.req;
  undefine d.age;
  undefine d.ver;
  undefine d.epoch;
  d.counted := false;
  undefine d.tag;
  undefine d.slverr;
end;

procedure clear_walk(var w : walk_t);
begin
  w.state := W_IDLE;
  w.stale := false;
  undefine w.tag;
  undefine w.ver;
  undefine w.fault;
end;

procedure clear_pend(var p : pend_t);
begin
  p.valid := false;
  undefine p.gen;
  undefine p.age;
  undefine p.ver;
end;

procedure count_up(var b : block_t; e : epoch_t);
begin
  assert b.count[e] < NUM_DESC "epoch count overflow";
  b.count[e] := b.count[e] + 1;
end;

procedure count_down(var b : block_t; e : epoch_t);
begin
  assert b.count[e] > 0 "epoch count underflow";
  b.count[e] := b.count[e] - 1;
end;

-- Retire a request that has not issued. Returns it SLVERR in its turn.
procedure retire_pre_issue(var n : block_t; d : desc_idx_t);
begin
  if n.desc[d].counted then
    count_down(n, n.desc[d].epoch);
  end;
  n.desc[d].state   := DS_COMPLETE;
  n.desc[d].slverr  := true;
  n.desc[d].counted := false;
  undefine n.desc[d].ver;
  undefine n.desc[d].epoch;
  if FIX_CANCEL then
    if stage_names(n.l1, d) then clear_stage(n.l1); end;
    if stage_names(n.l2, d) then clear_stage(n.l2); end;
    for m : mb_idx_t do
      if n.mb[m].valid & n.mb[m].desc = d then
        clear_mb(n.mb[m]);
      end;
    end;
  end;
end;

-- Retire an issued request and quarantine its tag.
procedure retire_issued(var n : block_t; d : desc_idx_t);
var t : dtag_idx_t;
begin
  t := n.desc[d].tag;
  n.dtag[t].state := T_QUAR;
  undefine n.dtag[t].desc;
  if n.desc[d].counted then
    count_down(n, n.desc[d].epoch);
  end;
  n.desc[d].state   := DS_COMPLETE;
  n.desc[d].slverr  := true;
  n.desc[d].counted := false;
  undefine n.desc[d].ver;
  undefine n.desc[d].epoch;
  undefine n.desc[d].tag;
end;

-- A translation result reaches a descriptor. The request that looked up
-- must still own it.
procedure deliver(var n : block_t; d : desc_idx_t; req : req_t;
                  fault : boolean; ver : ver_t; e : epoch_t;
                  expect : desc_state_t);
begin
  if n.desc[d].state = DS_FREE then
    error "translation result reached a free descriptor";
  end;
  if n.desc[d].req != req then
    error "translation result written into a descriptor another request owns";
  end;
  if n.desc[d].state != expect then
    error "translation result in an unexpected descriptor state";
  end;
  if fault then
    n.desc[d].state := DS_FAULT;
  else
    n.desc[d].state := DS_RESULT;
    n.desc[d].ver   := ver;
    n.desc[d].epoch := e;
  end;
end;

function quiescent() : boolean;
begin
  return forall d : desc_idx_t do blk.desc[d].state = DS_FREE endforall
       & !blk.l1.valid & !blk.l2.valid
       & forall f : func_t do blk.walk[f].state = W_IDLE endforall
       & forall t : dtag_idx_t do blk.dtag[t].state = T_FREE endforall
       & forall t : itag_idx_t do blk.itag[t].state = T_FREE endforall
       & blk.ring_head = ring_tail
       & forall r : req_t do !open_req[r] endforall;
end;

-- ============================================================================
-- Reset
-- ============================================================================

procedure block_reset(var n : block_t; quarantine : boolean);
begin
  for d : desc_idx_t do
    clear_desc(n.desc[d]);
  end;
  for f : func_t do
    n.order[f].len := 0;
    undefine n.order[f].slot;
    clear_walk(n.walk[f]);
    n.tlb[f].valid := false;
    undefine n.tlb[f].ver;
  end;
  clear_stage(n.l1);
  clear_stage(n.l2);
  for m : mb_idx_t do
    clear_mb(n.mb[m]);
  end;
  n.epoch  := 0;
  n.count[0] := 0;
  n.count[1] := 0;
  n.settle := 0;
  n.ring_head := 0;
  for t : dtag_idx_t do
    undefine n.dtag[t].desc;
    if quarantine then
      n.dtag[t].state := T_QUAR;
      n.dtag[t].age   := 0;
    else
      n.dtag[t].state := T_FREE;
      undefine n.dtag[t].age;
    end;
  end;
  for t : itag_idx_t do
    undefine n.itag[t].func;
    if quarantine then
      n.itag[t].state := T_QUAR;
      n.itag[t].age   := 0;
    else
      n.itag[t].state := T_FREE;
      undefine n.itag[t].age;
    end;
  end;
  n.reset_hold := quarantine;
end;

-- ============================================================================
-- Function-level reset of function 0
-- ============================================================================

procedure flr(var n : block_t);
begin
  for d : desc_idx_t do
    if n.desc[d].state != DS_FREE & n.desc[d].func = 0 then
      if n.desc[d].state = DS_ISSUED then
        retire_issued(n, d);
      elsif pre_issue(n.desc[d].state) then
        retire_pre_issue(n, d);
      end;
    end;
  end;
  for m : mb_idx_t do
    if n.mb[m].valid & n.mb[m].func = 0 then
      clear_mb(n.mb[m]);
    end;
  end;
  if n.walk[0].state = W_WAIT then
    n.itag[n.walk[0].tag].state := T_QUAR;
  end;
  clear_walk(n.walk[0]);
  n.tlb[0].valid := false;
  undefine n.tlb[0].ver;
  n.epoch    := 0;
  n.count[0] := 0;
  n.count[1] := 0;
  n.settle   := 0;
  n.ring_head := ring_tail;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

procedure cycle(ev : event_t; grant : grant_t; tick : boolean);
var b         : block_t;
var n         : block_t;
var t         : 0..NUM_DTAG;
var it        : 0..NUM_ITAG;
var d         : desc_idx_t;
var p         : 0..QUOTA;
var f         : func_t;
var inv_now   : boolean;
var deliver_f : array [func_t] of boolean;
var placed    : boolean;
var free_d    : 0..NUM_DESC;
begin
  b := blk;
  n := blk;
  inv_now := false;

  -- Block reset
  if ev = EV_RST then
    for r : req_t do
      open_req[r] := false;
    end;
    block_reset(n, FIX_RESET_QUAR);
    n.ring_head := ring_tail;
    rst_left := false;
  else

  -- Function-level reset
  if ev = EV_FLR then
    flr(n);
    flr_left := false;
  end;

  -- Completion pipeline
  if ev = EV_CPL_D0 | ev = EV_CPL_D1 | ev = EV_BAD_D0 | ev = EV_BAD_D1 then
    if ev = EV_CPL_D0 | ev = EV_BAD_D0 then t := 0; else t := 1; end;
    if n.dtag[t].state = T_BUSY then
      d := n.dtag[t].desc;
      if pend_d[t].gen != gen_d[t] then
        error "completion accepted by a request that did not issue its tag";
      end;
      if ev = EV_CPL_D0 | ev = EV_CPL_D1 then
        if n.desc[d].counted then
          count_down(n, n.desc[d].epoch);
        end;
        n.desc[d].state   := DS_COMPLETE;
        n.desc[d].slverr  := false;
        n.desc[d].counted := false;
        undefine n.desc[d].ver;
        undefine n.desc[d].epoch;
        undefine n.desc[d].tag;
        n.dtag[t].state := T_FREE;
        undefine n.dtag[t].desc;
        undefine n.dtag[t].age;
      else
        retire_issued(n, d);
      end;
    end;
    if ev = EV_CPL_D0 | ev = EV_CPL_D1 then
      clear_pend(pend_d[t]);
    else
      bad_left := false;
    end;
  end;

  if ev = EV_CPL_I0_OLD | ev = EV_CPL_I0_NEW
   | ev = EV_CPL_I1_OLD | ev = EV_CPL_I1_NEW then
    if ev = EV_CPL_I0_OLD | ev = EV_CPL_I0_NEW then it := 0; else it := 1; end;
    if n.itag[it].state = T_BUSY then
      if pend_i[it].gen != gen_i[it] then
        error "walk completion accepted by a walk that did not issue its tag";
      end;
      f := n.itag[it].func;
      assert n.walk[f].state = W_WAIT & n.walk[f].tag = it
        "busy internal tag without its walk";
      n.walk[f].state := W_DELIVER;
      n.walk[f].fault := false;
      if f = 0 & (ev = EV_CPL_I0_NEW | ev = EV_CPL_I1_NEW) then
        n.walk[f].ver := pte_ver;
      else
        n.walk[f].ver := pend_i[it].ver;
      end;
      undefine n.walk[f].tag;
      n.itag[it].state := T_FREE;
      undefine n.itag[it].func;
      undefine n.itag[it].age;
    end;
    clear_pend(pend_i[it]);
  end;

  -- Timeouts of issued reads and of table reads
  for dd : desc_idx_t do
    if n.desc[dd].state = DS_ISSUED & b.desc[dd].state = DS_ISSUED then
      if n.desc[dd].age >= TIMEOUT then
        retire_issued(n, dd);
      end;
    end;
  end;
  for ff : func_t do
    if n.walk[ff].state = W_WAIT & b.walk[ff].state = W_WAIT then
      if n.itag[n.walk[ff].tag].age >= TIMEOUT then
        n.itag[n.walk[ff].tag].state := T_QUAR;
        undefine n.walk[ff].tag;
        n.walk[ff].state := W_DELIVER;
        n.walk[ff].fault := true;
        undefine n.walk[ff].ver;
      end;
    end;
  end;

  -- Queue heads: timeout and faulted heads answer SLVERR in their turn
  for ff : func_t do
    p := head_pos(n, ff);
    if p < QUOTA then
      d := n.order[ff].slot[p];
      if n.desc[d].state = b.desc[d].state then
        if n.desc[d].age >= TIMEOUT | n.desc[d].state = DS_FAULT then
          retire_pre_issue(n, d);
        end;
      end;
    end;
  end;

  -- Quarantine end
  for tt : dtag_idx_t do
    if n.dtag[tt].state = T_QUAR & n.dtag[tt].age >= QUAR_TICKS then
      n.dtag[tt].state := T_FREE;
      undefine n.dtag[tt].age;
    end;
  end;
  for tt : itag_idx_t do
    if n.itag[tt].state = T_QUAR & n.itag[tt].age >= QUAR_TICKS then
      n.itag[tt].state := T_FREE;
      undefine n.itag[tt].func;
      undefine n.itag[tt].age;
    end;
  end;
  if n.reset_hold then
    n.reset_hold := exists tt : dtag_idx_t do n.dtag[tt].state != T_FREE endexists
                  | exists tt : itag_idx_t do n.itag[tt].state != T_FREE endexists;
  end;

  -- Invalidation unit
  if ev != EV_FLR then
    if b.settle > 0 then
      n.settle := b.settle - 1;
    elsif b.ring_head < ring_tail & b.count[1 - b.epoch] = 0 then
      if b.ring_head < NUM_INV then
        inv_now := true;
        n.tlb[0].valid := false;
        undefine n.tlb[0].ver;
        if b.walk[0].state = W_WAIT | b.walk[0].state = W_DELIVER then
          n.walk[0].stale := true;
        end;
        n.epoch  := 1 - b.epoch;
        n.settle := SETTLE_CYCLES;
      else
        wait_done := true;
      end;
      n.ring_head := b.ring_head + 1;
    end;
  end;

  -- Walk delivery stage
  for ff : func_t do
    deliver_f[ff] := false;
    if b.walk[ff].state = W_DELIVER & n.walk[ff].state = W_DELIVER then
      if b.walk[ff].stale then
        n.walk[ff].state := W_NEED_TAG;
        n.walk[ff].stale := false;
        undefine n.walk[ff].ver;
        undefine n.walk[ff].fault;
      else
        deliver_f[ff] := true;
        if !b.walk[ff].fault then
          if !(FIX_CLEAR_WINS & inv_now & ff = 0) then
            n.tlb[ff].valid := true;
            n.tlb[ff].ver   := b.walk[ff].ver;
          end;
        end;
        for m : mb_idx_t do
          if n.mb[m].valid & n.mb[m].func = ff then
            deliver(n, n.mb[m].desc, n.mb[m].req, b.walk[ff].fault,
                    b.walk[ff].ver, b.epoch, DS_PARKED);
            clear_mb(n.mb[m]);
          end;
        end;
        clear_walk(n.walk[ff]);
      end;
    end;
  end;

  -- Lookup stage 2: select, or park the miss
  if b.l2.valid & n.l2.valid then
    d := b.l2.desc;
    f := b.l2.func;
    if b.l2.hit then
      deliver(n, d, b.l2.req, false, b.l2.ver, b.l2.epoch, DS_LOOKUP);
    elsif deliver_f[f] then
      -- joins the walk that delivers in this cycle
      deliver(n, d, b.l2.req, b.walk[f].fault, b.walk[f].ver, b.epoch,
              DS_LOOKUP);
    else
      if n.desc[d].state = DS_FREE then
        error "miss parked for a free descriptor";
      end;
      if n.desc[d].req != b.l2.req then
        error "miss parked for a descriptor another request owns";
      end;
      placed := false;
      for m : mb_idx_t do
        if !placed & !n.mb[m].valid then
          n.mb[m].valid := true;
          n.mb[m].desc  := d;
          n.mb[m].req   := b.l2.req;
          n.mb[m].func  := f;
          placed := true;
        end;
      end;
      if placed then
        n.desc[d].state := DS_PARKED;
        if n.walk[f].state = W_IDLE then
          n.walk[f].state := W_NEED_TAG;
          n.walk[f].stale := false;
        end;
      else
        n.desc[d].state := DS_QUEUED;
      end;
    end;
  end;

  -- Lookup stage 1: compare and sample the epoch
  if b.l1.valid & n.l1.valid then
    n.l2 := b.l1;
    n.l2.hit := b.tlb[b.l1.func].valid;
    if n.l2.hit then
      n.l2.ver := b.tlb[b.l1.func].ver;
    end;
    n.l2.epoch := b.epoch;
  else
    clear_stage(n.l2);
  end;
  clear_stage(n.l1);

  -- Translation scheduler
  placed := false;
  for dd : desc_idx_t do
    if !placed & b.desc[dd].state = DS_QUEUED & n.desc[dd].state = DS_QUEUED then
      n.desc[dd].state := DS_LOOKUP;
      n.l1.valid := true;
      n.l1.desc  := dd;
      n.l1.req   := b.desc[dd].req;
      n.l1.func  := b.desc[dd].func;
      placed := true;
    end;
  end;

  -- Requester takes results and counts the sampled epoch
  for dd : desc_idx_t do
    if b.desc[dd].state = DS_RESULT & n.desc[dd].state = DS_RESULT then
      n.desc[dd].state := DS_XLATED;
      if b.desc[dd].func = 0 then
        count_up(n, b.desc[dd].epoch);
        n.desc[dd].counted := true;
      end;
    end;
  end;

  -- Issue the granted head
  if grant > 0 then
    f := grant - 1;
    p := head_pos(b, f);
    if p < QUOTA then
      d := b.order[f].slot[p];
      if b.desc[d].state = DS_XLATED & n.desc[d].state = DS_XLATED then
        t := NUM_DTAG;
        for tt : dtag_idx_t do
          if t = NUM_DTAG & b.dtag[tt].state = T_FREE & n.dtag[tt].state = T_FREE then
            t := tt;
          end;
        end;
        if t < NUM_DTAG then
          if f = 0 & wait_done & b.desc[d].ver < pte_ver then
            error "TLP with a stale translation accepted after WAIT done";
          end;
          if pend_d[t].valid then
            error "DMA tag reissued while a completion for its last use can still arrive";
          end;
          n.dtag[t].state := T_BUSY;
          n.dtag[t].desc  := d;
          n.dtag[t].age   := 0;
          gen_d[t] := 1 - gen_d[t];
          pend_d[t].valid := true;
          pend_d[t].gen   := gen_d[t];
          pend_d[t].age   := 0;
          undefine pend_d[t].ver;
          n.desc[d].state := DS_ISSUED;
          n.desc[d].tag   := t;
        end;
      end;
    end;
  end;

  -- Walker takes a tag and issues its table read, or drops a stale one
  for ff : func_t do
    if b.walk[ff].state = W_WAIT & n.walk[ff].state = W_WAIT & b.walk[ff].stale then
      n.itag[b.walk[ff].tag].state := T_QUAR;
      n.walk[ff].state := W_NEED_TAG;
      n.walk[ff].stale := false;
      undefine n.walk[ff].tag;
    elsif b.walk[ff].state = W_NEED_TAG & n.walk[ff].state = W_NEED_TAG then
      it := NUM_ITAG;
      if !FIX_INT_CAP | itag_allowed(n, ff) then
        for tt : itag_idx_t do
          if it = NUM_ITAG & b.itag[tt].state = T_FREE & n.itag[tt].state = T_FREE then
            it := tt;
          end;
        end;
      end;
      if it < NUM_ITAG then
        if pend_i[it].valid then
          error "internal tag reissued while a completion for its last use can still arrive";
        end;
        n.itag[it].state := T_BUSY;
        n.itag[it].func  := ff;
        n.itag[it].age   := 0;
        gen_i[it] := 1 - gen_i[it];
        pend_i[it].valid := true;
        pend_i[it].gen   := gen_i[it];
        pend_i[it].age   := 0;
        if ff = 0 then
          pend_i[it].ver := pte_ver;
        else
          pend_i[it].ver := 0;
        end;
        n.walk[ff].state := W_WAIT;
        n.walk[ff].tag   := it;
        n.walk[ff].stale := false;
      end;
    end;
  end;

  -- Responses leave in acceptance order
  for ff : func_t do
    if b.order[ff].len > 0 then
      d := b.order[ff].slot[0];
      if b.desc[d].state = DS_COMPLETE & n.desc[d].state = DS_COMPLETE then
        if !open_req[b.desc[d].req] then
          error "second response for one request";
        end;
        if b.desc[d].req <= last_resp[ff] then
          error "responses of one function out of acceptance order";
        end;
        open_req[b.desc[d].req] := false;
        last_resp[ff] := b.desc[d].req;
        clear_desc(n.desc[d]);
        if b.order[ff].len = 2 then
          n.order[ff].slot[0] := b.order[ff].slot[1];
        end;
        n.order[ff].len := b.order[ff].len - 1;
        undefine n.order[ff].slot[n.order[ff].len];
      end;
    end;
  end;

  -- Accept a new request
  if ev = EV_REQ_F0 | ev = EV_REQ_F1 then
    if ev = EV_REQ_F0 then f := 0; else f := 1; end;
    free_d := NUM_DESC;
    for dd : desc_idx_t do
      if free_d = NUM_DESC & b.desc[dd].state = DS_FREE & n.desc[dd].state = DS_FREE then
        free_d := dd;
      end;
    end;
    assert free_d < NUM_DESC "request accepted without a free descriptor";
    d := free_d;
    next_req := next_req + 1;
    n.desc[d].state   := DS_QUEUED;
    n.desc[d].func    := f;
    n.desc[d].req     := next_req;
    n.desc[d].age     := 0;
    n.desc[d].counted := false;
    n.desc[d].slverr  := false;
    n.order[f].slot[n.order[f].len] := d;
    n.order[f].len := n.order[f].len + 1;
    open_req[next_req] := true;
  end;

  -- Driver posts the next ring command
  if ev = EV_CMD then
    if ring_tail < NUM_INV then
      pte_ver := pte_ver + 1;
    end;
    ring_tail := ring_tail + 1;
  end;

  endif;

  -- Tick: ages advance and old requests at the host can no longer answer
  if tick then
    for dd : desc_idx_t do
      if n.desc[dd].state != DS_FREE & n.desc[dd].state != DS_COMPLETE then
        if n.desc[dd].age < TIMEOUT then
          n.desc[dd].age := n.desc[dd].age + 1;
        end;
      end;
    end;
    for tt : dtag_idx_t do
      if n.dtag[tt].state != T_FREE & n.dtag[tt].age < QUAR_TICKS then
        n.dtag[tt].age := n.dtag[tt].age + 1;
      end;
      if pend_d[tt].valid then
        if pend_d[tt].age = LATE_BOUND then
          clear_pend(pend_d[tt]);
        else
          pend_d[tt].age := pend_d[tt].age + 1;
        end;
      end;
    end;
    for tt : itag_idx_t do
      if n.itag[tt].state != T_FREE & n.itag[tt].age < QUAR_TICKS then
        n.itag[tt].age := n.itag[tt].age + 1;
      end;
      if pend_i[tt].valid then
        if pend_i[tt].age = LATE_BOUND then
          clear_pend(pend_i[tt]);
        else
          pend_i[tt].age := pend_i[tt].age + 1;
        end;
      end;
    end;
  end;

  blk := n;
end;

-- ============================================================================
-- Environment
-- ============================================================================

function event_enabled(ev : event_t) : boolean;
var f : func_t;
begin
  switch ev
    case EV_NONE:
      return true;
    case EV_REQ_F0, EV_REQ_F1:
      if ev = EV_REQ_F0 then f := 0; else f := 1; end;
      return next_req < NUM_REQ & !blk.reset_hold
           & blk.order[f].len < QUOTA
           & exists d : desc_idx_t do blk.desc[d].state = DS_FREE endexists;
    case EV_CMD:
      return ring_tail < NUM_INV + 1;
    case EV_CPL_D0, EV_BAD_D0:
      return pend_d[0].valid & (ev = EV_CPL_D0 | bad_left);
    case EV_CPL_D1, EV_BAD_D1:
      return pend_d[1].valid & (ev = EV_CPL_D1 | bad_left);
    case EV_CPL_I0_OLD, EV_CPL_I0_NEW:
      return pend_i[0].valid;
    case EV_CPL_I1_OLD, EV_CPL_I1_NEW:
      return pend_i[1].valid;
    case EV_FLR:
      return flr_left;
    case EV_RST:
      return rst_left;
  end;
  return false;
end;

procedure scenario_start();
begin
  block_reset(blk, false);
  for t : dtag_idx_t do
    clear_pend(pend_d[t]);
    gen_d[t] := 0;
  end;
  for t : itag_idx_t do
    clear_pend(pend_i[t]);
    gen_i[t] := 0;
  end;
  pte_ver   := 0;
  ring_tail := 0;
  wait_done := false;
  next_req  := 0;
  for r : req_t do
    open_req[r] := false;
  end;
  for f : func_t do
    last_resp[f] := 0;
  end;
  flr_left := true;
  rst_left := true;
  bad_left := true;
end;

startstate "start"
begin
  scenario_start();
end;

-- An idle block starts the next scenario, so only a stuck block stutters.
rule "idle block starts again"
  quiescent()
==>
begin
  scenario_start();
end;

ruleset ev : event_t; grant : grant_t; tick : boolean do
  rule "cycle"
    event_enabled(ev) & (grant = 0 | head_ready(blk, grant - 1))
  ==>
  begin
    cycle(ev, grant, tick);
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "a busy DMA tag is held by exactly the request that issued it"
  forall t : dtag_idx_t do
    blk.dtag[t].state = T_BUSY ->
      (blk.desc[blk.dtag[t].desc].state = DS_ISSUED
       & blk.desc[blk.dtag[t].desc].tag = t)
  endforall
  & forall d : desc_idx_t do
      blk.desc[d].state = DS_ISSUED ->
        (blk.dtag[blk.desc[d].tag].state = T_BUSY
         & blk.dtag[blk.desc[d].tag].desc = d)
    endforall;

invariant "a busy internal tag is held by exactly one walk"
  forall t : itag_idx_t do
    blk.itag[t].state = T_BUSY ->
      (blk.walk[blk.itag[t].func].state = W_WAIT
       & blk.walk[blk.itag[t].func].tag = t)
  endforall;

invariant "epoch counts match the counted requests"
  forall e : epoch_t do
    blk.count[e] = (0 + (blk.desc[0].counted & blk.desc[0].epoch = e ? 1 : 0)
                      + (blk.desc[1].counted & blk.desc[1].epoch = e ? 1 : 0))
  endforall;

invariant "a function that holds no internal tag can always get one"
  forall f : func_t do
    (blk.walk[f].state = W_NEED_TAG & itags_held(blk, f) = 0 & !blk.reset_hold)
      -> exists t : itag_idx_t do blk.itag[t].state = T_FREE endexists
  endforall;

-- ============================================================================
-- Cover points
-- ============================================================================

cover "WAIT done"
  wait_done;

cover "translated request held in the non-current epoch"
  exists d : desc_idx_t do
    blk.desc[d].counted & blk.desc[d].epoch != blk.epoch
  endexists;

cover "miss in stage 2 while its walk delivers"
  blk.l2.valid & !blk.l2.hit
  & blk.walk[blk.l2.func].state = W_DELIVER & !blk.walk[blk.l2.func].stale;

cover "head retired while its walk is outstanding"
  exists d : desc_idx_t do
    blk.desc[d].state = DS_COMPLETE & blk.desc[d].slverr
    & blk.walk[blk.desc[d].func].state = W_WAIT
  endexists;

cover "late completion possible for a quarantined DMA tag"
  exists t : dtag_idx_t do
    blk.dtag[t].state = T_QUAR & pend_d[t].valid
  endexists;

cover "reset quarantine with a table read still at the host"
  blk.reset_hold & exists t : itag_idx_t do pend_i[t].valid endexists;

cover "walk of one function waits while the other holds a quarantined tag"
  exists f : func_t do
    blk.walk[f].state = W_NEED_TAG
    & exists t : itag_idx_t do
        blk.itag[t].state = T_QUAR & blk.itag[t].func != f
      endexists
  endexists;
