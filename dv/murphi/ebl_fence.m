-- ============================================================================
-- ebl_fence.m : invalidation fence protocol, message level
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  -- The unit that samples the epoch also increments that epoch's count. With
  -- false the requester counts when the result reaches it, which leaves a
  -- window where the sampled request is in neither count.
  FIX_COUNT_AT_SAMPLE : true;

  -- A read stays counted until its completion has been taken. With false it
  -- leaves the count when its MRd is accepted, and the WAIT status write can
  -- pass the MRd on the link.
  FIX_READ_HOLD       : true;

  -- An invalidation flips the epoch only when the non-current count is zero.
  GUARD_FLIP          : true;

  -- The WAIT status write carries RO and IDO clear, so it never passes an
  -- earlier posted write.
  STATUS_STRICT_ORDER : true;

  NUM_INV             : 2;
  LINK_SIZE           : 4;

-- ============================================================================
-- Types
-- ============================================================================

type
  page_t      : 0..1;
  ver_t       : 0..NUM_INV;
  epoch_t     : 0..1;
  count_t     : 0..2;
  itag_t      : 0..1;
  slot_t      : 0..LINK_SIZE-1;
  link_len_t  : 0..LINK_SIZE;
  ring_idx_t  : 0..NUM_INV;
  ring_ptr_t  : 0..NUM_INV+1;
  response_t  : 0..2;

  dma_kind_t  : enum { DMA_READ, DMA_WRITE };
  engine_t    : enum { ENG_IDLE, ENG_WAIT, ENG_DONE };
  desc_t      : enum { DESC_IDLE, DESC_LOOKUP, DESC_XLATE, DESC_READY,
                       DESC_WAIT_CPL, DESC_DONE };
  walk_t      : enum { WALK_IDLE, WALK_NEED_TAG, WALK_WAIT };
  tag_state_t : enum { TAG_FREE, TAG_BUSY, TAG_QUAR };
  tlp_kind_t  : enum { TLP_DMA_RD, TLP_DMA_WR, TLP_WALK_RD, TLP_STATUS };
  cmd_kind_t  : enum { CMD_INV, CMD_WAIT };

  result_msg_t : record
    valid   : boolean;
    ver     : ver_t;
    epoch   : epoch_t;
    counted : boolean;
  end;

  walk_read_t : record
    valid : boolean;
    page  : page_t;
  end;

  tlp_t : record
    kind : tlp_kind_t;
    page : page_t;
    ver  : ver_t;
    tag  : itag_t;
  end;

  walk_cpl_t : record
    valid : boolean;
    ver   : ver_t;
  end;

  dma_cpl_t : record
    valid   : boolean;
    tainted : boolean;
  end;

  cmd_t : record
    kind : cmd_kind_t;
    page : page_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- engine
  engine_state   : engine_t;
  responses      : response_t;

  -- DMA requester descriptor
  desc_state     : desc_t;
  desc_kind      : dma_kind_t;
  desc_page      : page_t;
  desc_ver       : ver_t;
  desc_epoch     : epoch_t;
  desc_counted   : boolean;

  -- TLB and miss buffer
  tlb_valid      : array [page_t] of boolean;
  tlb_ver        : array [page_t] of ver_t;
  lookup_msg     : boolean;
  result_msg     : result_msg_t;
  miss_parked    : boolean;

  -- walker
  walk_state     : walk_t;
  walk_page      : page_t;
  walk_tag       : itag_t;
  walk_stale     : boolean;
  itag_state     : array [itag_t] of tag_state_t;

  -- epoch and counts
  epoch          : epoch_t;
  count          : array [epoch_t] of count_t;

  -- invalidation unit
  ring           : array [ring_idx_t] of cmd_t;
  ring_tail      : ring_ptr_t;
  ring_head      : ring_ptr_t;
  wait_done      : boolean;

  -- transmit queues ahead of the controller
  tx_dma         : boolean;
  tx_walk        : array [itag_t] of walk_read_t;
  tx_status      : boolean;

  -- link and host
  link           : array [slot_t] of tlp_t;
  link_len       : link_len_t;
  walk_cpl       : array [itag_t] of walk_cpl_t;
  dma_cpl        : dma_cpl_t;
  pte_ver        : array [page_t] of ver_t;
  driver_done    : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function posted(kind : tlp_kind_t) : boolean;
begin
  return kind = TLP_DMA_WR | kind = TLP_STATUS;
end;

-- PCIe ordering for requests in one direction: a posted request may pass a
-- non-posted one, non-posted requests may pass each other, and nothing
-- passes a posted write unless the later write has relaxed ordering.
function may_pass(later : tlp_kind_t; earlier : tlp_kind_t) : boolean;
begin
  if posted(earlier) then
    return later = TLP_STATUS & !STATUS_STRICT_ORDER;
  end;
  return true;
end;

function stale(page : page_t; ver : ver_t) : boolean;
begin
  return ver < pte_ver[page];
end;

procedure link_push(kind : tlp_kind_t; page : page_t; ver : ver_t; tag : itag_t);
begin
  assert link_len < LINK_SIZE "link overflow";
  link[link_len].kind := kind;
  link[link_len].page := page;
  link[link_len].ver  := ver;
  link[link_len].tag  := tag;
  link_len := link_len + 1;
end;

procedure link_remove(slot : slot_t);
begin
  for i : slot_t do
    if i >= slot & i < link_len - 1 then
      link[i] := link[i + 1];
    end;
  end;
  link_len := link_len - 1;
  undefine link[link_len];
end;

procedure count_up(e : epoch_t);
begin
  assert count[e] < 2 "epoch count overflow";
  count[e] := count[e] + 1;
end;

procedure count_down(e : epoch_t);
begin
  assert count[e] > 0 "epoch count underflow";
  count[e] := count[e] - 1;
end;

procedure send_result(ver : ver_t);
begin
  if result_msg.valid then
    error "second translation result for one request";
  end;
  result_msg.valid   := true;
  result_msg.ver     := ver;
  result_msg.epoch   := epoch;
  result_msg.counted := FIX_COUNT_AT_SAMPLE;
  if FIX_COUNT_AT_SAMPLE then
    count_up(epoch);
  end;
end;

procedure respond();
begin
  responses    := responses + 1;
  engine_state := ENG_DONE;
  desc_state   := DESC_DONE;
  undefine desc_ver;
  undefine desc_epoch;
end;

function quiescent() : boolean;
begin
  return engine_state = ENG_DONE
       & ring_head = NUM_INV + 1
       & driver_done
       & link_len = 0
       & walk_state = WALK_IDLE
       & forall t : itag_t do itag_state[t] = TAG_FREE endforall;
end;

-- ============================================================================
-- Start states
-- ============================================================================

-- The TLB starts cold or with both pages cached at version 0.
ruleset warm : boolean do
  startstate "start"
  begin
    engine_state := ENG_IDLE;
    responses    := 0;

    desc_state   := DESC_IDLE;
    undefine desc_kind;
    undefine desc_page;
    undefine desc_ver;
    undefine desc_epoch;
    desc_counted := false;

    for p : page_t do
      tlb_valid[p] := warm;
      if warm then
        tlb_ver[p] := 0;
      else
        undefine tlb_ver[p];
      end;
      pte_ver[p] := 0;
    end;
    lookup_msg := false;
    result_msg.valid := false;
    undefine result_msg.ver;
    undefine result_msg.epoch;
    undefine result_msg.counted;
    miss_parked := false;

    walk_state := WALK_IDLE;
    undefine walk_page;
    undefine walk_tag;
    walk_stale := false;
    for t : itag_t do
      itag_state[t] := TAG_FREE;
      tx_walk[t].valid := false;
      undefine tx_walk[t].page;
      walk_cpl[t].valid := false;
      undefine walk_cpl[t].ver;
    end;

    epoch := 0;
    for e : epoch_t do
      count[e] := 0;
    end;

    undefine ring;
    ring_tail := 0;
    ring_head := 0;
    wait_done := false;

    tx_dma    := false;
    tx_status := false;
    undefine link;
    link_len  := 0;
    dma_cpl.valid := false;
    undefine dma_cpl.tainted;
    driver_done := false;
  end;
endruleset;

-- ============================================================================
-- Engine and DMA requester
-- ============================================================================

ruleset kind : dma_kind_t; page : page_t do
  rule "engine issues DMA"
    engine_state = ENG_IDLE
  ==>
  begin
    engine_state := ENG_WAIT;
    desc_state   := DESC_LOOKUP;
    desc_kind    := kind;
    desc_page    := page;
    lookup_msg   := true;
  end;
endruleset;

rule "requester takes translation"
  result_msg.valid
==>
begin
  if desc_state != DESC_XLATE then
    error "translation result in an unexpected descriptor state";
  end;
  desc_ver   := result_msg.ver;
  desc_epoch := result_msg.epoch;
  if !result_msg.counted then
    count_up(result_msg.epoch);
  end;
  desc_counted := true;
  desc_state   := DESC_READY;
  tx_dma       := true;
  result_msg.valid := false;
  undefine result_msg.ver;
  undefine result_msg.epoch;
  undefine result_msg.counted;
end;

rule "requester takes read completion"
  dma_cpl.valid
==>
begin
  if desc_state != DESC_WAIT_CPL then
    error "DMA completion in an unexpected descriptor state";
  end;
  if dma_cpl.tainted then
    error "read data taken from memory after WAIT done reached the engine";
  end;
  if desc_counted then
    count_down(desc_epoch);
    desc_counted := false;
  end;
  dma_cpl.valid := false;
  undefine dma_cpl.tainted;
  respond();
end;

-- ============================================================================
-- TLB lookup
-- ============================================================================

rule "TLB lookup"
  lookup_msg
==>
begin
  if desc_state != DESC_LOOKUP then
    error "lookup for a descriptor that is not waiting for one";
  end;
  lookup_msg := false;
  desc_state := DESC_XLATE;

  if tlb_valid[desc_page] then
    send_result(tlb_ver[desc_page]);
  else
    miss_parked := true;
    if walk_state = WALK_IDLE then
      walk_state := WALK_NEED_TAG;
      walk_page  := desc_page;
      walk_stale := false;
    elsif walk_page != desc_page then
      error "miss with the only walk busy on another page";
    end;
  end;
end;

-- ============================================================================
-- Walker
-- ============================================================================

ruleset t : itag_t do
  rule "walker issues table read"
    walk_state = WALK_NEED_TAG & itag_state[t] = TAG_FREE
  ==>
  begin
    itag_state[t]    := TAG_BUSY;
    walk_tag         := t;
    walk_state       := WALK_WAIT;
    walk_stale       := false;
    tx_walk[t].valid := true;
    tx_walk[t].page  := walk_page;
  end;
endruleset;

-- A stale walk gives up its tag to quarantine and restarts on a new one.
rule "walker restarts stale walk"
  walk_state = WALK_WAIT & walk_stale
==>
begin
  itag_state[walk_tag] := TAG_QUAR;
  undefine walk_tag;
  walk_state := WALK_NEED_TAG;
  walk_stale := false;
end;

ruleset t : itag_t do
  rule "walk completion"
    walk_cpl[t].valid
  ==>
  var ver : ver_t;
  begin
    ver := walk_cpl[t].ver;
    walk_cpl[t].valid := false;
    undefine walk_cpl[t].ver;

    if itag_state[t] = TAG_QUAR then
      -- An unexpected completion is dropped. None can follow it, so the
      -- quarantine ends here.
      itag_state[t] := TAG_FREE;
    elsif itag_state[t] = TAG_BUSY & walk_state = WALK_WAIT & walk_tag = t then
      itag_state[t] := TAG_FREE;
      undefine walk_tag;
      if walk_stale then
        walk_state := WALK_NEED_TAG;
        walk_stale := false;
      else
        tlb_valid[walk_page] := true;
        tlb_ver[walk_page]   := ver;
        if miss_parked then
          miss_parked := false;
          send_result(ver);
        end;
        walk_state := WALK_IDLE;
        undefine walk_page;
      end;
    else
      error "walk completion for a tag the walker does not hold";
    end;
  end;
endruleset;

-- ============================================================================
-- Invalidation unit
-- ============================================================================

rule "invalidation unit runs INV"
  ring_head < ring_tail
  & ring[ring_head].kind = CMD_INV
  & (!GUARD_FLIP | count[1 - epoch] = 0)
==>
var page : page_t;
begin
  page := ring[ring_head].page;
  tlb_valid[page] := false;
  undefine tlb_ver[page];
  if walk_state = WALK_WAIT & walk_page = page then
    walk_stale := true;
  end;
  epoch := 1 - epoch;
  ring_head := ring_head + 1;
end;

rule "invalidation unit completes WAIT"
  ring_head < ring_tail
  & ring[ring_head].kind = CMD_WAIT
  & count[1 - epoch] = 0
==>
begin
  wait_done := true;
  tx_status := true;
  ring_head := ring_head + 1;
end;

-- ============================================================================
-- Controller acceptance
-- ============================================================================

rule "controller accepts DMA TLP"
  tx_dma & link_len < LINK_SIZE
==>
begin
  if desc_state != DESC_READY then
    error "DMA TLP queued for a descriptor that is not ready";
  end;
  if wait_done & stale(desc_page, desc_ver) then
    error "TLP with a stale translation accepted after WAIT done";
  end;
  tx_dma := false;

  if desc_kind = DMA_WRITE then
    link_push(TLP_DMA_WR, desc_page, desc_ver, 0);
    count_down(desc_epoch);
    desc_counted := false;
    respond();
  else
    link_push(TLP_DMA_RD, desc_page, desc_ver, 0);
    desc_state := DESC_WAIT_CPL;
    if !FIX_READ_HOLD then
      count_down(desc_epoch);
      desc_counted := false;
    end;
  end;
end;

ruleset t : itag_t do
  rule "controller accepts table read"
    tx_walk[t].valid & link_len < LINK_SIZE
  ==>
  begin
    link_push(TLP_WALK_RD, tx_walk[t].page, 0, t);
    tx_walk[t].valid := false;
    undefine tx_walk[t].page;
  end;
endruleset;

rule "controller accepts status write"
  tx_status & link_len < LINK_SIZE
==>
begin
  link_push(TLP_STATUS, 0, 0, 0);
  tx_status := false;
end;

-- ============================================================================
-- Host
-- ============================================================================

ruleset i : slot_t do
  rule "host executes TLP"
    i < link_len
    & forall j : slot_t do
        j >= i | may_pass(link[i].kind, link[j].kind)
      endforall
  ==>
  var entry : tlp_t;
  begin
    entry := link[i];
    link_remove(i);

    switch entry.kind
      case TLP_DMA_WR:
        if driver_done & stale(entry.page, entry.ver) then
          error "stale DMA write reached memory after WAIT done";
        end;
      case TLP_DMA_RD:
        dma_cpl.valid   := true;
        dma_cpl.tainted := driver_done & stale(entry.page, entry.ver);
      case TLP_WALK_RD:
        walk_cpl[entry.tag].valid := true;
        walk_cpl[entry.tag].ver   := pte_ver[entry.page];
      case TLP_STATUS:
        driver_done := true;
    end;
  end;
endruleset;

-- Software updates the PTE before it writes the command.
ruleset page : page_t do
  rule "driver posts INV"
    ring_tail < NUM_INV & pte_ver[page] < NUM_INV
  ==>
  begin
    pte_ver[page] := pte_ver[page] + 1;
    ring[ring_tail].kind := CMD_INV;
    ring[ring_tail].page := page;
    ring_tail := ring_tail + 1;
  end;
endruleset;

rule "driver posts WAIT"
  ring_tail = NUM_INV
==>
begin
  ring[ring_tail].kind := CMD_WAIT;
  ring[ring_tail].page := 0;
  ring_tail := ring_tail + 1;
end;

rule "all work done"
  quiescent()
==>
begin
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "one response per request"
  responses <= 1;

invariant "response only after acceptance"
  engine_state = ENG_DONE -> responses = 1;

invariant "counted request sits in its own epoch count"
  desc_counted -> count[desc_epoch] >= 1;

liveness "all work can finish"
  quiescent();

-- ============================================================================
-- Cover points
-- ============================================================================

cover "WAIT seen done by the driver"
  driver_done;

cover "stale walk restarted on a new tag"
  exists t : itag_t do itag_state[t] = TAG_QUAR endexists;

cover "translated request held in the non-current epoch"
  desc_counted & desc_epoch != epoch;

cover "invalidation parked on the non-current count"
  ring_head < ring_tail & ring[ring_head].kind = CMD_INV & count[1 - epoch] > 0;
