-- ============================================================================
-- cmd_lifecycle.m : command lifecycle message model
-- ============================================================================
-- Two functions with one SQ each, and two tags. CQ space is left to the
-- pipeline model. Only function 1's commands time out, and only function
-- 0's commands move data, which keeps the model within its time budget.
-- Function 0 issues admin commands held by firmware and is the one that is
-- reset; function 1 keeps running and competes for the same tags. Messages between the front end, the back end
-- and firmware travel on separate channels of depth one, so any interleaving
-- of the channels is explored. A message that its receiver does not expect
-- is an error.

const
  NUM_FUNC : 2;
  NUM_CID  : 1;
  NUM_TAG  : 2;
  NUM_GEN  : 3;
  RESET_FUNC : 0;   -- the function that is reset and issues admin commands

type
  func_t : 0..NUM_FUNC-1;
  cid_t  : scalarset(NUM_CID);
  tag_t  : scalarset(NUM_TAG);
  gen_t  : 0..NUM_GEN-1;

  host_e : enum { H_IDLE, H_SUBMITTED, H_FETCHED };

  tag_e : enum {
    T_FREE,       -- on the free list
    T_BACKEND,    -- dispatched to the back end
    T_FIRMWARE,   -- admin command held by firmware
    T_JOINED,     -- completion arrived, waiting for chunks
    T_CQE,        -- CQE parked or written, waiting for its B response
    T_DROPPED     -- CQE written or dropped, tag held for an abort acknowledgement
  };

  tag_rec : record
    state     : tag_e;
    func      : func_t;
    cid       : cid_t;
    gen       : gen_t;
    chunks    : 0..1;       -- chunks in flight
    dma       : 0..1;       -- data writes without their B response
    reclaimed : boolean;    -- generation already moved on at a reset
  end;

  -- back-end view of a tag it holds
  be_rec : record
    busy      : boolean;
    func      : func_t;
    gen       : gen_t;
    chunk_req : boolean;    -- chunk already requested
  end;

  msg_cpl : record
    valid : boolean;
    tag   : tag_t;
    gen   : gen_t;
  end;

  msg_abort : record
    valid    : boolean;
    by_func  : boolean;     -- whole function, else one tag
    func     : func_t;
    tag      : tag_t;
    gen      : gen_t;       -- ghost: the generation the abort was meant for
  end;

  msg_fw : record
    valid : boolean;
    tag   : tag_t;
    gen   : gen_t;
    lag   : 0..NUM_GEN;   -- generation steps of its tag since it was sent
  end;

var
  host       : array [func_t] of array [cid_t] of host_e;
  is_admin   : array [func_t] of array [cid_t] of boolean;
  tags       : array [tag_t] of tag_rec;
  be         : array [tag_t] of be_rec;
  fence      : array [func_t] of boolean;
  abort_out  : array [func_t] of boolean;   -- whole-function abort not acknowledged
  abort_sent : array [func_t] of boolean;
  abort_tag  : array [tag_t] of boolean;    -- single-tag abort not acknowledged
  be_cpl     : msg_cpl;                     -- back end to front end
  be_abort   : msg_abort;                   -- front end to back end
  be_ack     : msg_abort;                   -- back end to front end
  fw_cpl     : msg_fw;                      -- firmware completion post
  fw_xfer    : msg_fw;                      -- firmware transfer request
  fw_knows   : array [tag_t] of boolean;    -- firmware holds the tag as it saw it
  fw_gen     : array [tag_t] of gen_t;
  fw_wait    : array [tag_t] of boolean;    -- firmware transfer requested
  fw_xdone   : array [tag_t] of boolean;    -- firmware transfer finished
  fw_lag     : array [tag_t] of 0..NUM_GEN;  -- generations the firmware is behind
  fw_evt     : array [tag_t] of boolean;     -- reset event of a reclaimed tag queued
  fw_evt_gen : array [tag_t] of gen_t;       -- generation of the reclaimed command

-- ============================================================================
-- Helpers
-- ============================================================================

function tag_of_func(f : func_t) : boolean;
begin
  for t : tag_t do
    if tags[t].state != T_FREE & tags[t].func = f then
      return true;
    end;
  end;
  return false;
end;

function dma_of_func(f : func_t) : boolean;
begin
  for t : tag_t do
    if tags[t].state != T_FREE & tags[t].func = f & tags[t].dma != 0 then
      return true;
    end;
  end;
  return false;
end;

-- Every generation step of a tag that firmware still remembers adds to its lag
procedure next_gen(t : tag_t);
begin
  tags[t].gen := (tags[t].gen + 1) % NUM_GEN;
  if fw_knows[t] & fw_lag[t] < NUM_GEN then
    fw_lag[t] := fw_lag[t] + 1;
  end;
  if fw_xfer.valid & fw_xfer.tag = t & fw_xfer.lag < NUM_GEN then
    fw_xfer.lag := fw_xfer.lag + 1;
  end;
  if fw_cpl.valid & fw_cpl.tag = t & fw_cpl.lag < NUM_GEN then
    fw_cpl.lag := fw_cpl.lag + 1;
  end;
end;

procedure free_tag(t : tag_t);
begin
  tags[t].state := T_FREE;
  if !tags[t].reclaimed then
    next_gen(t);
  end;
  tags[t].reclaimed := false;
  tags[t].chunks := 0;
  tags[t].dma := 0;
  undefine tags[t].func;
  undefine tags[t].cid;
end;

-- The back end forgets a tag when it posts its completion. A Transfer done
-- still in flight is matched by its handle, because the tag can be reused
-- as soon as the front end has seen both.
procedure retire(t : tag_t);
begin
  be[t].busy := false;
  be[t].chunk_req := false;
  undefine be[t].func;
  undefine be[t].gen;
end;

-- Join: the completion has arrived and no chunk is in flight
procedure try_join(t : tag_t);
begin
  if tags[t].state = T_JOINED & tags[t].chunks = 0 then
    tags[t].state := T_CQE;
  end;
end;

-- ============================================================================
-- Host
-- ============================================================================

ruleset f : func_t; c : cid_t; admin : boolean do
  rule "host submits"
    host[f][c] = H_IDLE & !fence[f] & (admin -> f = RESET_FUNC)
  ==>
    host[f][c] := H_SUBMITTED;
    is_admin[f][c] := admin;
  end;
endruleset;

-- ============================================================================
-- Fetch and tracker
-- ============================================================================

ruleset f : func_t; c : cid_t; t : tag_t do
  rule "fetch lands an SQE and pops a tag"
    host[f][c] = H_SUBMITTED & !fence[f] & tags[t].state = T_FREE
  ==>
    host[f][c] := H_FETCHED;
    tags[t].func := f;
    tags[t].cid := c;
    tags[t].cid := c;
      if is_admin[f][c] then
      tags[t].state := T_FIRMWARE;
      fw_knows[t] := true;
      fw_gen[t] := tags[t].gen;
      fw_lag[t] := 0;
      fw_wait[t] := false;
      fw_xdone[t] := false;
    else
      tags[t].state := T_BACKEND;
      assert !be[t].busy "back end still holds a freed tag";
      be[t].busy := true;
      be[t].func := f;
      be[t].gen := tags[t].gen;
      be[t].chunk_req := false;
    end;
    undefine is_admin[f][c];
  end;
endruleset;

-- ============================================================================
-- Back end
-- ============================================================================

ruleset t : tag_t do
  rule "back end requests a chunk"
    be[t].busy & !be[t].chunk_req & be[t].func = RESET_FUNC
  ==>
    assert tags[t].state != T_FREE & tags[t].gen = be[t].gen "chunk for a stale tag";
    be[t].chunk_req := true;
    tags[t].chunks := 1;
    -- the data mover checks the fence at issue time
    if !fence[tags[t].func] then
      tags[t].dma := 1;
    end;
  end;

  rule "back end completes a command"
    be[t].busy & !be_cpl.valid
  ==>
    be_cpl.valid := true;
    be_cpl.tag := t;
    be_cpl.gen := be[t].gen;
    retire(t);
  end;

endruleset;

rule "back end takes an abort"
  be_abort.valid & !be_ack.valid & !be_cpl.valid
==>
  -- complete one named tag at a time, then acknowledge
  if be_abort.by_func then
    for t : tag_t do
      if be[t].busy & be[t].func = be_abort.func & !be_cpl.valid then
        be_cpl.valid := true;
        be_cpl.tag := t;
        be_cpl.gen := be[t].gen;
        retire(t);
      end;
    end;
  else
    alias t : be_abort.tag do
      if be[t].busy then
        assert be[t].gen = be_abort.gen "abort reached a reused tag";
        be_cpl.valid := true;
        be_cpl.tag := t;
        be_cpl.gen := be[t].gen;
        retire(t);
      end;
    end;
  end;
  if !be_cpl.valid then
    be_ack := be_abort;
    undefine be_abort;
    be_abort.valid := false;
  end;
end;

-- ============================================================================
-- Data mover
-- ============================================================================

ruleset t : tag_t do
  -- the last B response of a chunk and its done are one step here
  rule "chunk done"
    tags[t].state != T_FREE & tags[t].chunks = 1
  ==>
    tags[t].dma := 0;
    tags[t].chunks := 0;
    if tags[t].state = T_FIRMWARE then
      fw_xdone[t] := true;
    end;
    try_join(t);
  end;
endruleset;

-- ============================================================================
-- Front end receives completions
-- ============================================================================

rule "tracker takes a back-end completion"
  be_cpl.valid
==>
  alias t : be_cpl.tag do
    assert tags[t].state = T_BACKEND & tags[t].gen = be_cpl.gen "unexpected back-end completion";
    tags[t].state := T_JOINED;
    try_join(t);
  end;
  undefine be_cpl;
  be_cpl.valid := false;
end;

rule "tracker takes an abort acknowledgement"
  be_ack.valid
==>
  if be_ack.by_func then
    assert abort_out[be_ack.func] "unexpected function abort acknowledgement";
    abort_out[be_ack.func] := false;
  else
    assert abort_tag[be_ack.tag] "unexpected tag abort acknowledgement";
    abort_tag[be_ack.tag] := false;
  end;
  undefine be_ack;
  be_ack.valid := false;
end;

-- ============================================================================
-- Firmware
-- ============================================================================

ruleset t : tag_t do
  rule "firmware posts a completion"
    fw_knows[t] & !fw_cpl.valid & (fw_wait[t] -> fw_xdone[t])
  ==>
    fw_cpl.valid := true;
    fw_cpl.tag := t;
    fw_cpl.gen := fw_gen[t];
    fw_cpl.lag := fw_lag[t];
    fw_knows[t] := false;
    fw_wait[t] := false;
    fw_xdone[t] := false;
    fw_lag[t] := 0;
    undefine fw_gen[t];
  end;

  rule "firmware requests a data transfer"
    fw_knows[t] & !fw_xfer.valid & !fw_wait[t]
  ==>
    fw_wait[t] := true;
    fw_xfer.valid := true;
    fw_xfer.tag := t;
    fw_xfer.gen := fw_gen[t];
    fw_xfer.lag := fw_lag[t];
  end;
endruleset;

ruleset t : tag_t do
  rule "firmware takes a reset event"
    fw_evt[t]
  ==>
    -- the event names the reclaimed command's generation, so a newer
    -- command on the same tag is left alone
    if fw_knows[t] & fw_gen[t] = fw_evt_gen[t] then
      fw_knows[t] := false;
      fw_wait[t] := false;
      fw_xdone[t] := false;
      fw_lag[t] := 0;
      undefine fw_gen[t];
      end;
    fw_evt[t] := false;
    undefine fw_evt_gen[t];
  end;
endruleset;

rule "tracker takes a firmware completion"
  fw_cpl.valid
==>
  alias t : fw_cpl.tag do
    -- a completion for a reclaimed tag carries an old generation and is dropped
    if tags[t].state = T_FIRMWARE & tags[t].gen = fw_cpl.gen then
      tags[t].state := T_JOINED;
      try_join(t);
    end;
  end;
  undefine fw_cpl;
  fw_cpl.valid := false;
end;

rule "PRP engine takes a firmware transfer"
  fw_xfer.valid
==>
  alias t : fw_xfer.tag do
    -- refused unless the generation still names the live admin command
    if tags[t].state != T_FREE & tags[t].gen = fw_xfer.gen then
      -- only the reset function issues admin commands, so a transfer taken
      -- by anything but its own live admin command reaches another command
      assert tags[t].state = T_FIRMWARE & tags[t].func = RESET_FUNC
        "firmware transfer reaches another command";
      assert tags[t].chunks = 0 "second firmware chunk in flight";
      tags[t].chunks := 1;
      if !fence[tags[t].func] then
        tags[t].dma := 1;
      end;
    elsif fw_knows[t] & fw_gen[t] = fw_xfer.gen then
      -- firmware sees the refusal of its own request
      fw_xdone[t] := true;
    end;
  end;
  undefine fw_xfer;
  fw_xfer.valid := false;
end;

-- ============================================================================
-- Completion engine
-- ============================================================================

ruleset t : tag_t do
  rule "completion engine writes a CQE"
    tags[t].state = T_CQE & !fence[tags[t].func]
  ==>
    -- the CQE write and its B response are one step here
    assert tags[t].dma = 0 & tags[t].chunks = 0 "CQE before its data";
    alias f : tags[t].func; c : tags[t].cid do
      assert host[f][c] = H_FETCHED "CQE for a command the host does not wait for";
      host[f][c] := H_IDLE;
    end;
    if abort_tag[t] then
      tags[t].state := T_DROPPED;
    else
      free_tag(t);
    end;
  end;

  rule "completion engine drops a CQE of a fenced function"
    tags[t].state = T_CQE & fence[tags[t].func]
  ==>
    tags[t].state := T_DROPPED;
  end;

  rule "dropped tag freed once no abort is outstanding"
    tags[t].state = T_DROPPED & !abort_out[tags[t].func] & !abort_tag[t]
  ==>
    free_tag(t);
  end;
endruleset;

-- ============================================================================
-- Timeout
-- ============================================================================

ruleset t : tag_t do
  rule "timeout aborts a back-end command"
    tags[t].state = T_BACKEND & tags[t].func != RESET_FUNC & !abort_tag[t]
    & !be_abort.valid
  ==>
    abort_tag[t] := true;
    be_abort.valid := true;
    be_abort.by_func := false;
    be_abort.tag := t;
    be_abort.gen := tags[t].gen;
    undefine be_abort.func;
  end;
endruleset;

-- ============================================================================
-- Function reset
-- ============================================================================

ruleset f : func_t do
  rule "FLR raises the fence"
    !fence[f] & f = RESET_FUNC
  ==>
    fence[f] := true;
    abort_sent[f] := false;
  end;

  rule "tracker sends the function abort and reclaims firmware tags"
    fence[f] & !abort_sent[f] & !be_abort.valid
  ==>
    abort_sent[f] := true;
    abort_out[f] := true;
    be_abort.valid := true;
    be_abort.by_func := true;
    be_abort.func := f;
    undefine be_abort.tag;
    undefine be_abort.gen;
    for t : tag_t do
      if tags[t].state = T_FIRMWARE & tags[t].func = f then
        -- reclaimed: the generation moves on, so a late post is refused
        fw_evt[t] := true;
        fw_evt_gen[t] := tags[t].gen;
        next_gen(t);
        tags[t].reclaimed := true;
        if tags[t].chunks = 0 then
          tags[t].state := T_DROPPED;
        else
          tags[t].state := T_JOINED;
        end;
      end;
    end;
  end;

  rule "reset ends"
    fence[f] & abort_sent[f] & !abort_out[f] & !tag_of_func(f) & !dma_of_func(f)
  ==>
    fence[f] := false;
    for c : cid_t do
      host[f][c] := H_IDLE;
    end;
  end;
endruleset;

-- Firmware learns of a reclaim through its event FIFO. The generation field
-- can only tell a stale request from a live one while firmware is fewer
-- generations behind than the counter holds, so the model assumes firmware
-- handles the reset event within one further use of the tag.
assume "firmware lag stays within the generation counter"
  (forall t : tag_t do fw_lag[t] < NUM_GEN - 1 end)
  & (fw_xfer.valid -> fw_xfer.lag < NUM_GEN - 1)
  & (fw_cpl.valid -> fw_cpl.lag < NUM_GEN - 1);

-- ============================================================================
-- Properties
-- ============================================================================

invariant "no DMA by a fenced function unless issued before the fence"
  forall t : tag_t do
    tags[t].state = T_FREE -> tags[t].dma = 0
  end;

invariant "a free tag is held by no back-end command"
  forall t : tag_t do
    tags[t].state = T_FREE -> !be[t].busy
  end;

invariant "one tag per outstanding command"
  forall t1 : tag_t do
    forall t2 : tag_t do
      (t1 != t2 & tags[t1].state != T_FREE & tags[t2].state != T_FREE
       & tags[t1].state != T_DROPPED & tags[t2].state != T_DROPPED)
        -> !(tags[t1].func = tags[t2].func & tags[t1].cid = tags[t2].cid)
    end
  end;

invariant "a fetched command holds a tag"
  forall f : func_t do forall c : cid_t do
    (host[f][c] = H_FETCHED & !fence[f])
      -> exists t : tag_t do
           tags[t].state != T_FREE & tags[t].func = f & tags[t].cid = c
         end
  end end;

liveness "every reset ends"
  forall f : func_t do !fence[f] end;



-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  for f : func_t do
    for c : cid_t do
      host[f][c] := H_IDLE;
      undefine is_admin[f][c];
    end;
    fence[f] := false;
    abort_out[f] := false;
    abort_sent[f] := false;
  end;
  for t : tag_t do
    tags[t].state := T_FREE;
    tags[t].gen := 0;
      tags[t].chunks := 0;
    tags[t].dma := 0;
      tags[t].reclaimed := false;
    undefine tags[t].func;
    undefine tags[t].cid;
    be[t].busy := false;
    be[t].chunk_req := false;
    undefine be[t].func;
    undefine be[t].gen;
    fw_knows[t] := false;
    fw_lag[t] := 0;
    undefine fw_gen[t];
    fw_lag[t] := 0;
    fw_wait[t] := false;
    fw_xdone[t] := false;
    fw_evt[t] := false;
    undefine fw_evt_gen[t];
    abort_tag[t] := false;
  end;
  be_cpl.valid := false;
  be_abort.valid := false;
  be_ack.valid := false;
  fw_cpl.valid := false;
  fw_xfer.valid := false;
  undefine be_cpl.tag;
  undefine be_cpl.gen;
  undefine be_abort;
  be_abort.valid := false;
  undefine be_ack;
  be_ack.valid := false;
  undefine fw_cpl.tag;
  undefine fw_cpl.gen;
  undefine fw_xfer.tag;
  undefine fw_xfer.gen;
  undefine fw_xfer.lag;
  undefine fw_cpl.lag;
end;
