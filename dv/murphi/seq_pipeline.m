const
  SEQ_MOD: 4;
  ISS1: 2;             -- first data byte, so the stream wraps
  SLOTS: 2;
  BLOCKS: 3;
  RESERVE: 1;          -- blocks that the DMA cannot take
  DESCS: 3;
  HOSTQ: 1;
  WND_MAX: 1;
  SEG_LAT: 2;          -- segment lookup latency (cycles)
  LINK_GAP: 1;         -- start decisions refused on the cycle after a decision edge
  FORWARD_TXE: false;  -- the plan states no forwarding of the transmit event

type
  seq_t: 0..SEQ_MOD-1;
  wnd_t: 0..WND_MAX;
  slot_t: 0..SLOTS-1;
  qcnt_t: 0..SLOTS;
  block_t: 0..BLOCKS-1;
  bcnt_t: 0..BLOCKS;
  desc_idx_t: 0..DESCS-1;
  desc_cnt_t: 0..DESCS;
  hostq_idx_t: 0..HOSTQ-1;
  hostq_cnt_t: 0..HOSTQ;

  owner_t: enum { O_FREE, O_ORDER, O_PENDING, O_SENT };
  slot_state_t: enum { S_FREE, S_ARMED, S_RUN };
  frame_kind_t: enum { F_ORDER, F_HOST, F_RETX };

  block_r: record
    owner: owner_t;
    pinned: boolean;
    gen: boolean;        -- flips on every free, so a stale handle shows
  end;

  slot_r: record
    state: slot_state_t;
    spec: boolean;
    committed: boolean;
    block: block_t;
  end;

  desc_r: record
    seq: seq_t;
    block: block_t;
    gen: boolean;        -- block generation when the segment was first sent
  end;

  frame_r: record
    kind: frame_kind_t;
    word: 0..1;          -- two data words: first, last
    seq: seq_t;
    block: block_t;
    slot: slot_t;
    gen: boolean;
  end;

  txe_r: record
    good: boolean;
    kind: frame_kind_t;
    seq: seq_t;
    block: block_t;
    slot: slot_t;
  end;

var
  -- SEQUENCE ACCOUNTING
  snd_nxt: seq_t;
  snd_una: seq_t;
  snd_wnd: wnd_t;
  usable: wnd_t;

  -- ORDER SLOTS
  slots: array [slot_t] of slot_r;
  queue: array [slot_t] of slot_t;
  queue_len: qcnt_t;

  -- RETRANSMIT BUFFER
  blocks: array [block_t] of block_r;
  desc: array [desc_idx_t] of desc_r;
  desc_cnt: desc_cnt_t;
  hostq: array [hostq_idx_t] of block_t;
  hostq_cnt: hostq_cnt_t;

  -- PIPELINE REGISTERS
  frame_on: boolean;
  frame: frame_r;
  link_gap: 0..LINK_GAP;
  txe_on: boolean;
  txe: txe_r;
  lookup_on: boolean;
  lookup_wait: 0..SEG_LAT;
  retx_ready: boolean;   -- lookup answered, frame not started
  retx_desc: desc_r;

  -- REFERENCE
  stream_end: seq_t;     -- end of the committed stream


function seq_add(a: seq_t; b: seq_t): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function usable_of(una: seq_t; nxt: seq_t; wnd: wnd_t): wnd_t;
begin
  if seq_dist(una, nxt) >= wnd then
    return 0;
  end;
  return wnd - seq_dist(una, nxt);
end;

function free_blocks(): bcnt_t;
var n: bcnt_t;
begin
  n := 0;
  for b: block_t do
    if blocks[b].owner = O_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function any_free_block(): block_t;
var r: block_t;
begin
  for b: block_t do
    if blocks[BLOCKS - 1 - b].owner = O_FREE then
      r := BLOCKS - 1 - b;
    end;
  end;
  return r;
end;

procedure pop_queue();
begin
  for j: slot_t do
    if j + 1 < queue_len then
      queue[j] := queue[j + 1];
    end;
  end;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

procedure remove_from_queue(s: slot_t);
var found: boolean;
begin
  found := false;
  for j: slot_t do
    if j < queue_len & queue[j] = s then
      found := true;
    end;
    if found & j + 1 < queue_len then
      queue[j] := queue[j + 1];
    end;
  end;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

procedure release_block(b: block_t);
begin
  assert !blocks[b].pinned "pinned block freed";
  assert blocks[b].owner != O_FREE "block freed twice";
  blocks[b].owner := O_FREE;
  blocks[b].gen := !blocks[b].gen;
end;

procedure free_slot(s: slot_t);
begin
  slots[s].state := S_FREE;
  undefine slots[s].spec;
  undefine slots[s].committed;
  undefine slots[s].block;
end;

-- CLOCK EDGE
procedure push_desc(seq: seq_t; blk: block_t);
begin
  assert desc_cnt < DESCS "descriptor list full";
  desc[desc_cnt].seq := seq;
  desc[desc_cnt].block := blk;
  desc[desc_cnt].gen := blocks[blk].gen;
  desc_cnt := desc_cnt + 1;
  blocks[blk].owner := O_SENT;
end;

procedure pop_desc();
begin
  for j: desc_idx_t do
    if j + 1 < desc_cnt then
      desc[j] := desc[j + 1];
    end;
  end;
  desc_cnt := desc_cnt - 1;
  undefine desc[desc_cnt];
end;

procedure pop_hostq();
begin
  for j: hostq_idx_t do
    if j + 1 < hostq_cnt then
      hostq[j] := hostq[j + 1];
    end;
  end;
  hostq_cnt := hostq_cnt - 1;
  undefine hostq[hostq_cnt];
end;

-- one rule firing is one clock edge with the inputs of the cycle before it
ruleset beat: 0..2+2*SLOTS do     -- strategy beat: none, ARM spec, ARM conservative, commit or abort of a slot
ruleset host: boolean do
ruleset ack: 0..DESCS+1 do        -- DESCS+1 is no update, otherwise the SND.UNA step
ruleset ack_wnd: wnd_t do
ruleset rto: boolean do
  rule "edge"
    (beat = 0 | beat > 2 | (queue_len < SLOTS & free_blocks() > 0))
    & (beat < 3 | (slots[(beat - 3) / 2].state != S_FREE
                   & ((beat - 3) % 2 = 1 | !slots[(beat - 3) / 2].committed)))
    & (!host | (hostq_cnt < HOSTQ & free_blocks() > RESERVE + ((beat = 1 | beat = 2) ? 1 : 0)))
    & (ack = DESCS + 1 | (ack <= seq_dist(snd_una, stream_end) & !(ack = 0 & ack_wnd = snd_wnd)))
    & (ack != DESCS + 1 | ack_wnd = 0)
    & (!rto | (!lookup_on & !retx_ready & desc_cnt > 0))
  ==>
var in_arm: boolean;
var in_arm_spec: boolean;
var in_commit: array [slot_t] of boolean;
var in_abort: array [slot_t] of boolean;
var in_host: boolean;
var in_ack: boolean;
var in_ack_una: seq_t;
var in_ack_wnd: wnd_t;
var in_rto: boolean;
var cur_nxt: seq_t;
var cur_una: seq_t;
var cur_txe_on: boolean;
var cur_txe: txe_r;
var cur_frame_on: boolean;
var cur_frame: frame_r;
var cur_gap: 0..LINK_GAP;
var head_pinned: boolean;
var read_nxt: seq_t;
var answer: boolean;
var good: boolean;
var h: slot_t;
var b: block_t;
var nxt_before: seq_t;
var desc_before: desc_cnt_t;
begin
  cur_nxt := snd_nxt;
  cur_una := snd_una;
  cur_txe_on := txe_on;
  cur_txe := txe;
  cur_frame_on := frame_on;
  cur_frame := frame;
  cur_gap := link_gap;
  head_pinned := desc_cnt > 0;
  if desc_cnt > 0 then
    head_pinned := blocks[desc[0].block].pinned;
  end;
  in_arm := beat = 1 | beat = 2;
  in_arm_spec := beat = 1;
  for s: slot_t do
    in_commit[s] := beat >= 3 & (beat - 3) / 2 = s & (beat - 3) % 2 = 0;
    in_abort[s] := beat >= 3 & (beat - 3) / 2 = s & (beat - 3) % 2 = 1;
  end;
  in_host := host;
  in_ack := ack != DESCS + 1;
  if in_ack then
    in_ack_una := seq_add(snd_una, ack);
    in_ack_wnd := ack_wnd;
  end;
  in_rto := rto;

  read_nxt := snd_nxt;
  if FORWARD_TXE & txe_on then
    if txe.good & txe.kind != F_RETX then
      read_nxt := seq_add(snd_nxt, 1);
    end;
  end;

  -- strategy commit beats
  for s: slot_t do
    if in_commit[s] & slots[s].state != S_FREE then
      slots[s].committed := true;
    end;
  end;

  -- allocation: ARM credit and DMA blocks
  if in_arm then
    for j: slot_t do
      if slots[SLOTS - 1 - j].state = S_FREE then
        h := SLOTS - 1 - j;
      end;
    end;
    b := any_free_block();
    blocks[b].owner := O_ORDER;
    slots[h].state := S_ARMED;
    slots[h].spec := in_arm_spec;
    slots[h].committed := false;
    slots[h].block := b;
    queue[queue_len] := h;
    queue_len := queue_len + 1;
  end;
  if in_host then
    b := any_free_block();
    blocks[b].owner := O_PENDING;
    hostq[hostq_cnt] := b;
    hostq_cnt := hostq_cnt + 1;
  end;

  -- transmit event of the last decision edge
  if cur_txe_on then
    nxt_before := snd_nxt;
    desc_before := desc_cnt;
    if cur_txe.kind = F_ORDER & cur_txe.good then
      assert cur_txe.seq = snd_nxt "order frame carried a stale SND.NXT";
      snd_nxt := seq_add(snd_nxt, 1);
      stream_end := seq_add(stream_end, 1);
      push_desc(cur_txe.seq, cur_txe.block);
    elsif cur_txe.kind = F_ORDER then
      release_block(cur_txe.block);
      assert snd_nxt = nxt_before & desc_cnt = desc_before "aborted frame moved the send state";
    elsif cur_txe.kind = F_HOST then
      assert cur_txe.seq = snd_nxt "host frame carried a stale SND.NXT";
      assert hostq_cnt > 0 & hostq[0] = cur_txe.block "host segment sent out of order";
      snd_nxt := seq_add(snd_nxt, 1);
      stream_end := seq_add(stream_end, 1);
      pop_hostq();
      push_desc(cur_txe.seq, cur_txe.block);
    else
      blocks[cur_txe.block].pinned := false;
    end;
  end;

  -- engine update
  if in_ack then
    snd_una := in_ack_una;
    snd_wnd := in_ack_wnd;
  end;
  usable := usable_of(snd_una, snd_nxt, snd_wnd);

  -- segment lookup answers and pins
  answer := false;
  if lookup_on then
    if lookup_wait > 1 then
      lookup_wait := lookup_wait - 1;
    else
      answer := true;
      lookup_on := false;
      lookup_wait := 0;
      if desc_cnt > 0 then
        retx_ready := true;
        retx_desc := desc[0];
        blocks[desc[0].block].pinned := true;
      end;
    end;
  end;
  if in_rto then
    lookup_on := true;
    lookup_wait := SEG_LAT;
  end;

  -- background free of one acknowledged segment, on the pin as registered before this
  -- edge; it yields to a lookup answered on the same edge
  if desc_cnt > 0 & !answer then
    if seq_dist(desc[0].seq, cur_una) >= 1 & seq_dist(desc[0].seq, cur_una) <= DESCS
       & !head_pinned then
      release_block(desc[0].block);
      pop_desc();
    end;
  end;

  -- patch point
  txe_on := false;
  undefine txe;
  if link_gap > 0 then
    link_gap := link_gap - 1;
  end;
  if cur_frame_on then
    good := true;
    if cur_frame.kind = F_ORDER then
      good := (slots[cur_frame.slot].committed) & !in_abort[cur_frame.slot];
    end;
    if cur_frame.word = 1 | (cur_frame.kind = F_ORDER & in_abort[cur_frame.slot]) then
      txe_on := true;
      txe.good := good;
      txe.kind := cur_frame.kind;
      txe.seq := cur_frame.seq;
      txe.block := cur_frame.block;
      if cur_frame.kind = F_ORDER then
        txe.slot := cur_frame.slot;
        pop_queue();
        free_slot(cur_frame.slot);
      else
        undefine txe.slot;
        assert blocks[cur_frame.block].owner != O_FREE & blocks[cur_frame.block].gen = cur_frame.gen
          "streamed block was freed";
        assert cur_frame.kind = F_HOST | blocks[cur_frame.block].owner = O_SENT
          "retransmitted block left the sent list";
      end;
      frame_on := false;
      undefine frame;
      link_gap := LINK_GAP;
    else
      frame.word := 1;
    end;
  end;

  -- aborts of orders not on the wire
  for s: slot_t do
    if in_abort[s] & slots[s].state = S_ARMED then
      release_block(slots[s].block);
      remove_from_queue(s);
      free_slot(s);
    end;
  end;

  -- start decision on registered state, first word on the next cycle
  if !cur_frame_on & cur_gap = 0 then
    if queue_len > 0 & slots[queue[0]].state = S_ARMED
       & (slots[queue[0]].spec | slots[queue[0]].committed) & usable_of(cur_una, cur_nxt, snd_wnd) >= 1
       & !in_abort[queue[0]] then
      frame_on := true;
      frame.kind := F_ORDER;
      frame.word := 0;
      frame.seq := read_nxt;
      frame.block := slots[queue[0]].block;
      frame.slot := queue[0];
      frame.gen := blocks[slots[queue[0]].block].gen;
      slots[queue[0]].state := S_RUN;
    elsif retx_ready then
      frame_on := true;
      frame.kind := F_RETX;
      frame.word := 0;
      frame.seq := retx_desc.seq;
      frame.block := retx_desc.block;
      undefine frame.slot;
      frame.gen := retx_desc.gen;
      retx_ready := false;
      undefine retx_desc;
    elsif hostq_cnt > 0 & usable_of(cur_una, cur_nxt, snd_wnd) >= 1 then
      frame_on := true;
      frame.kind := F_HOST;
      frame.word := 0;
      frame.seq := read_nxt;
      frame.block := hostq[0];
      undefine frame.slot;
      frame.gen := blocks[hostq[0]].gen;
    end;
  end;

  -- a conservative order whose window is short waits; a speculative one falls back
  if queue_len > 0 then
    if slots[queue[0]].state = S_ARMED & slots[queue[0]].spec & usable < 1 then
      slots[queue[0]].spec := false;
    end;
  end;

  end;
end; end; end; end; end;

function count_owner(o: owner_t): bcnt_t;
var n: bcnt_t;
begin
  n := 0;
  for b: block_t do
    if blocks[b].owner = o then
      n := n + 1;
    end;
  end;
  return n;
end;

function busy_slots(): qcnt_t;
var n: qcnt_t;
begin
  n := 0;
  for s: slot_t do
    if slots[s].state != S_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function idle(): boolean;
begin
  return queue_len = 0 & hostq_cnt = 0 & desc_cnt = 0 & !frame_on & !txe_on & !lookup_on
         & !retx_ready & count_owner(O_FREE) = BLOCKS;
end;

startstate "open"
begin
  snd_nxt := ISS1;
  snd_una := ISS1;
  snd_wnd := WND_MAX;
  usable := WND_MAX;
  undefine slots;
  for s: slot_t do
    slots[s].state := S_FREE;
  end;
  undefine queue;
  queue_len := 0;
  for b: block_t do
    blocks[b].owner := O_FREE;
    blocks[b].pinned := false;
    blocks[b].gen := false;
  end;
  undefine desc;
  desc_cnt := 0;
  undefine hostq;
  hostq_cnt := 0;
  frame_on := false;
  undefine frame;
  link_gap := 0;
  txe_on := false;
  undefine txe;
  lookup_on := false;
  lookup_wait := 0;
  retx_ready := false;
  undefine retx_desc;
  stream_end := ISS1;
end;

-- PROPERTIES
invariant "no block lost: order blocks"
  count_owner(O_ORDER) = busy_slots() + ((txe_on & txe.kind = F_ORDER) ? 1 : 0);

invariant "no block lost: pending and sent blocks"
  count_owner(O_PENDING) = hostq_cnt & count_owner(O_SENT) = desc_cnt
  & (forall j: desc_idx_t do j < desc_cnt -> blocks[desc[j].block].owner = O_SENT end)
  & (forall j: hostq_idx_t do j < hostq_cnt -> blocks[hostq[j]].owner = O_PENDING end);

invariant "descriptors are contiguous and end at SND.NXT"
  (forall j: desc_idx_t do j + 1 < desc_cnt -> seq_add(desc[j].seq, 1) = desc[j + 1].seq end)
  & (desc_cnt > 0 -> seq_add(desc[desc_cnt - 1].seq, 1) = snd_nxt);

invariant "SND.NXT is the end of the committed stream"
  snd_nxt = stream_end;

invariant "SND.UNA at or before SND.NXT, inside the largest window"
  seq_dist(snd_una, snd_nxt) <= WND_MAX;

invariant "usable window register"
  usable = usable_of(snd_una, snd_nxt, snd_wnd);

invariant "only a retransmission pins"
  forall b: block_t do blocks[b].pinned -> blocks[b].owner = O_SENT end;

invariant "the reserve stays free of host segments"
  count_owner(O_PENDING) + count_owner(O_SENT) <= BLOCKS;

liveness "every block can come back"
  idle();
