const
  SEQ_MOD: 16;     -- sequence space
  ISS1: 13;        -- first data byte, so the stream wraps
  SLOTS: 2;        -- order slots
  ORDERS: 2;       -- ARMs in one run
  HOST_LEN: 2;     -- one host segment of two bytes
  STREAM: 4;       -- data bytes at most (orders one byte each)
  DESCS: 3;
  CHAN: 2;         -- messages in flight per direction
  PEER_BUF: 2;     -- peer receive buffer
  DUP_THRESH: 3;

type
  seq_t: 0..SEQ_MOD-1;
  dist_t: 0..SEQ_MOD-1;
  len_t: 0..HOST_LEN;
  wnd_t: 0..PEER_BUF;
  slot_t: 0..SLOTS-1;
  qidx_t: 0..SLOTS;
  desc_idx_t: 0..DESCS-1;
  desc_cnt_t: 0..DESCS;
  chan_idx_t: 0..CHAN-1;
  chan_cnt_t: 0..CHAN;
  off_t: 0..STREAM-1;
  byte_cnt_t: 0..STREAM;
  label_t: 0..ORDERS+HOST_LEN;   -- 0 is no byte, 1..ORDERS order bytes, then host bytes
  order_id_t: 0..ORDERS;

  slot_state_t: enum { S_FREE, S_ARMED, S_RUN };

  slot_r: record
    state: slot_state_t;
    spec: boolean;
    committed: boolean;
    id: order_id_t;
  end;

  desc_r: record
    seq: seq_t;
    len: len_t;
    data: array [0..HOST_LEN-1] of label_t;
  end;

  msg_kind_t: enum { M_DATA, M_FIN, M_PROBE, M_ACK };

  msg_r: record
    kind: msg_kind_t;
    seq: seq_t;
    len: len_t;
    data: array [0..HOST_LEN-1] of label_t;
    ack: seq_t;
    wnd: wnd_t;
  end;

var
  -- sender
  snd_nxt: seq_t;
  snd_una: seq_t;
  snd_wnd: wnd_t;
  slots: array [slot_t] of slot_r;
  queue: array [slot_t] of slot_t;   -- undecided orders, oldest first
  queue_len: qidx_t;
  arms: order_id_t;
  link_busy: boolean;                -- an order frame is on the wire
  link_slot: slot_t;
  host_submitted: boolean;
  host_pending: boolean;
  close_req: boolean;
  fin_sent: boolean;
  fin_seq: seq_t;
  desc: array [desc_idx_t] of desc_r;
  desc_cnt: desc_cnt_t;
  committed_log: array [off_t] of label_t;
  committed_bytes: byte_cnt_t;
  dupacks: 0..DUP_THRESH;
  persist_on: boolean;

  -- peer
  rcv_nxt: seq_t;
  peer_buffered: wnd_t;
  peer_log: array [off_t] of label_t;
  peer_fin: boolean;

  -- channels
  to_peer: array [chan_idx_t] of msg_r;
  to_peer_cnt: chan_cnt_t;
  to_sender: array [chan_idx_t] of msg_r;
  to_sender_cnt: chan_cnt_t;

-- SEQUENCE ARITHMETIC
function seq_add(a: seq_t; b: dist_t): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_dist(a: seq_t; b: seq_t): dist_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function stream_off(s: seq_t): dist_t;
begin
  return seq_dist(ISS1, s);
end;

function in_flight(): dist_t;
begin
  return seq_dist(snd_una, snd_nxt);
end;

function usable(): wnd_t;
begin
  if in_flight() >= snd_wnd then
    return 0;
  end;
  return snd_wnd - in_flight();
end;

-- CHANNELS
procedure send_to_peer(m: msg_r);
begin
  -- a full channel loses the message
  if to_peer_cnt < CHAN then
    to_peer[to_peer_cnt] := m;
    to_peer_cnt := to_peer_cnt + 1;
  end;
end;

procedure send_to_sender(m: msg_r);
begin
  if to_sender_cnt < CHAN then
    to_sender[to_sender_cnt] := m;
    to_sender_cnt := to_sender_cnt + 1;
  end;
end;

procedure drop_to_peer(i: chan_idx_t);
begin
  for j: chan_idx_t do
    if j >= i & j + 1 < to_peer_cnt then
      to_peer[j] := to_peer[j + 1];
    end;
  end;
  to_peer_cnt := to_peer_cnt - 1;
  undefine to_peer[to_peer_cnt];
end;

procedure drop_to_sender(i: chan_idx_t);
begin
  for j: chan_idx_t do
    if j >= i & j + 1 < to_sender_cnt then
      to_sender[j] := to_sender[j + 1];
    end;
  end;
  to_sender_cnt := to_sender_cnt - 1;
  undefine to_sender[to_sender_cnt];
end;

procedure send_segment(d: desc_r);
var m: msg_r;
begin
  undefine m;
  m.kind := M_DATA;
  m.seq := d.seq;
  m.len := d.len;
  m.data := d.data;
  send_to_peer(m);
end;

procedure send_fin();
var m: msg_r;
begin
  undefine m;
  m.kind := M_FIN;
  m.seq := fin_seq;
  m.len := 0;
  send_to_peer(m);
end;

procedure peer_ack();
var m: msg_r;
begin
  undefine m;
  m.kind := M_ACK;
  m.ack := rcv_nxt;
  m.wnd := PEER_BUF - peer_buffered;
  send_to_sender(m);
end;

-- SENDER HELPERS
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
  assert found "aborted order not queued";
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

procedure free_slot(s: slot_t);
begin
  slots[s].state := S_FREE;
  undefine slots[s].spec;
  undefine slots[s].committed;
  undefine slots[s].id;
end;

-- good decision: SND.NXT, descriptor and committed stream move together
procedure push_new_data(d: desc_r);
begin
  assert desc_cnt < DESCS "descriptor list full";
  assert !fin_sent "new data after FIN";
  for j: 0..HOST_LEN-1 do
    if j < d.len then
      assert committed_bytes < STREAM "stream longer than the model";
      committed_log[committed_bytes] := d.data[j];
      committed_bytes := committed_bytes + 1;
    end;
  end;
  desc[desc_cnt] := d;
  desc_cnt := desc_cnt + 1;
  snd_nxt := seq_add(snd_nxt, d.len);
  persist_on := false;
  send_segment(d);
end;

function head_waits_for_window(): boolean;
begin
  if queue_len > 0 then
    if slots[queue[0]].state = S_ARMED & (slots[queue[0]].committed | slots[queue[0]].spec)
       & usable() < 1 then
      return true;
    end;
  end;
  return host_pending & usable() < HOST_LEN;
end;

-- STRATEGY
ruleset spec: boolean do
  rule "arm"
    arms < ORDERS & !close_req & exists s: slot_t do slots[s].state = S_FREE end
  ==>
  var s: slot_t;
  begin
    -- lowest free slot; the choice does not matter to the protocol
    for j: slot_t do
      if slots[SLOTS - 1 - j].state = S_FREE then
        s := SLOTS - 1 - j;
      end;
    end;
    arms := arms + 1;
    slots[s].state := S_ARMED;
    slots[s].spec := spec;
    slots[s].committed := false;
    slots[s].id := arms;
    queue[queue_len] := s;
    queue_len := queue_len + 1;
  end;
end;

ruleset s: slot_t do
  rule "commit"
    slots[s].state != S_FREE & !slots[s].committed
  ==>
  begin
    slots[s].committed := true;
  end;

  -- an abort is honoured until the good decision, commit or not
  rule "abort"
    slots[s].state != S_FREE
  ==>
  var nxt_before: seq_t;
  var desc_before: desc_cnt_t;
  begin
    nxt_before := snd_nxt;
    desc_before := desc_cnt;
    if slots[s].state = S_RUN then
      link_busy := false;
      undefine link_slot;
    end;
    remove_from_queue(s);
    free_slot(s);
    assert snd_nxt = nxt_before & desc_cnt = desc_before "abort moved the send state";
  end;
end;

rule "close"
  !close_req
==>
begin
  close_req := true;
end;

-- TRANSMIT
rule "order start"
  queue_len > 0 & !link_busy & slots[queue[0]].state = S_ARMED
  & (slots[queue[0]].spec | slots[queue[0]].committed) & usable() >= 1
==>
begin
  slots[queue[0]].state := S_RUN;
  link_busy := true;
  link_slot := queue[0];
end;

rule "order falls back to conservative"
  queue_len > 0 & slots[queue[0]].state = S_ARMED & slots[queue[0]].spec & usable() < 1
==>
begin
  slots[queue[0]].spec := false;
end;

-- the edge that places the last data word in the first MAC register
rule "order last word"
  link_busy
==>
var d: desc_r;
var s: slot_t;
begin
  s := link_slot;
  assert queue[0] = s "order on the wire is not the oldest";
  if slots[s].committed then
    undefine d;
    d.seq := snd_nxt;
    d.len := 1;
    d.data[0] := slots[s].id;
    d.data[1] := 0;
    push_new_data(d);
  end;
  link_busy := false;
  undefine link_slot;
  pop_queue();
  free_slot(s);
end;

rule "host submit"
  !host_submitted & !close_req
==>
begin
  host_submitted := true;
  host_pending := true;
end;

rule "host send"
  host_pending & !link_busy & usable() >= HOST_LEN
==>
var d: desc_r;
begin
  undefine d;
  d.seq := snd_nxt;
  d.len := HOST_LEN;
  d.data[0] := ORDERS + 1;
  d.data[1] := ORDERS + 2;
  push_new_data(d);
  host_pending := false;
end;

rule "fin"
  close_req & !fin_sent & queue_len = 0 & !host_pending & !link_busy
==>
begin
  fin_seq := snd_nxt;
  fin_sent := true;
  snd_nxt := seq_add(snd_nxt, 1);
  persist_on := false;
  send_fin();
end;

-- RETRANSMISSION AND PERSIST
procedure retransmit_head();
begin
  if desc_cnt > 0 then
    send_segment(desc[0]);
  else
    assert fin_sent & snd_una = fin_seq "data in flight without a descriptor";
    send_fin();
  end;
end;

rule "retransmission timeout"
  snd_una != snd_nxt & !link_busy
==>
begin
  retransmit_head();
  dupacks := 0;
end;

rule "fast retransmit"
  dupacks = DUP_THRESH & !link_busy
==>
begin
  retransmit_head();
  dupacks := 0;
end;

rule "blocked event"
  !persist_on & snd_una = snd_nxt & head_waits_for_window()
==>
begin
  persist_on := true;
end;

rule "persist probe"
  persist_on & !link_busy
==>
var m: msg_r;
begin
  undefine m;
  m.kind := M_PROBE;
  m.seq := seq_add(snd_una, SEQ_MOD - 1);
  m.len := 0;
  send_to_peer(m);
end;

-- SENDER RECEIVES
ruleset i: chan_idx_t do
  rule "sender takes ACK"
    i < to_sender_cnt
  ==>
  var m: msg_r;
  var ahead: dist_t;
  begin
    m := to_sender[i];
    drop_to_sender(i);
    ahead := seq_dist(snd_una, m.ack);
    if ahead > 0 & ahead <= in_flight() then
      -- new data acknowledged
      snd_una := m.ack;
      snd_wnd := m.wnd;
      dupacks := 0;
      while desc_cnt > 0 & seq_dist(desc[0].seq, snd_una) >= desc[0].len
            & seq_dist(desc[0].seq, snd_una) <= STREAM do
        for j: desc_idx_t do
          if j + 1 < desc_cnt then
            desc[j] := desc[j + 1];
          end;
        end;
        desc_cnt := desc_cnt - 1;
        undefine desc[desc_cnt];
      end;
    elsif ahead = 0 then
      if in_flight() > 0 & m.wnd = snd_wnd & dupacks < DUP_THRESH then
        dupacks := dupacks + 1;
      end;
      snd_wnd := m.wnd;
    else
      assert seq_dist(m.ack, snd_una) <= STREAM + 1 "ACK for data never sent";
    end;
    if persist_on & !(snd_una = snd_nxt & head_waits_for_window()) then
      persist_on := false;
    end;
  end;
end;

-- PEER
ruleset i: chan_idx_t do
  rule "peer takes segment"
    i < to_peer_cnt
  ==>
  var m: msg_r;
  var ahead: dist_t;
  var behind: dist_t;
  var seg_len: dist_t;
  begin
    m := to_peer[i];
    drop_to_peer(i);
    seg_len := m.len;
    if m.kind = M_FIN then
      seg_len := 1;
    end;
    ahead := seq_dist(rcv_nxt, m.seq);
    behind := seq_dist(m.seq, rcv_nxt);
    if m.kind = M_PROBE then
      -- a delayed probe may sit further behind, but it never carries new sequence space
      assert behind >= 1 & behind <= STREAM + 2 "probe ahead of SND.UNA - 1";
    elsif ahead = 0 then
      assert !peer_fin "segment after FIN";
      if m.kind = M_FIN then
        assert stream_off(m.seq) = committed_bytes "FIN before the committed stream";
        rcv_nxt := seq_add(rcv_nxt, 1);
        peer_fin := true;
      elsif m.len <= PEER_BUF - peer_buffered then
        for j: 0..HOST_LEN-1 do
          if j < m.len then
            assert m.data[j] = committed_log[stream_off(m.seq) + j] "byte differs from the committed stream";
            peer_log[stream_off(m.seq) + j] := m.data[j];
          end;
        end;
        rcv_nxt := seq_add(rcv_nxt, m.len);
        peer_buffered := peer_buffered + m.len;
      end;
    elsif behind > 0 & behind <= STREAM + 1 then
      -- old duplicate, must match what was taken
      assert behind >= seg_len "segment straddles RCV.NXT";
      for j: 0..HOST_LEN-1 do
        if j < m.len then
          assert m.data[j] = peer_log[stream_off(m.seq) + j] "retransmission differs from the original";
        end;
      end;
    else
      assert ahead <= PEER_BUF + 1 "segment beyond every window offered";
    end;
    peer_ack();
  end;
end;

rule "peer application reads"
  peer_buffered > 0
==>
begin
  peer_buffered := 0;
  peer_ack();   -- the window update, which the channel may lose
end;

-- CHANNEL FAULTS
ruleset i: chan_idx_t do
  rule "lose segment"
    i < to_peer_cnt
  ==>
  begin
    drop_to_peer(i);
  end;

  rule "lose ACK"
    i < to_sender_cnt
  ==>
  begin
    drop_to_sender(i);
  end;

  rule "duplicate segment"
    i < to_peer_cnt & to_peer_cnt < CHAN
  ==>
  begin
    send_to_peer(to_peer[i]);
  end;

  rule "duplicate ACK in the network"
    i < to_sender_cnt & to_sender_cnt < CHAN
  ==>
  begin
    send_to_sender(to_sender[i]);
  end;
end;

-- END OF RUN
function finished(): boolean;
begin
  return close_req & fin_sent & snd_una = snd_nxt & peer_fin & to_peer_cnt = 0 & to_sender_cnt = 0
         & !link_busy & queue_len = 0;
end;

rule "quiescent"
  finished()
==>
begin
end;

startstate "open"
begin
  undefine slots;
  for s: slot_t do
    slots[s].state := S_FREE;
  end;
  undefine queue;
  queue_len := 0;
  arms := 0;
  link_busy := false;
  undefine link_slot;
  snd_nxt := ISS1;
  snd_una := ISS1;
  snd_wnd := PEER_BUF;
  host_submitted := false;
  host_pending := false;
  close_req := false;
  fin_sent := false;
  undefine fin_seq;
  undefine desc;
  desc_cnt := 0;
  for j: off_t do
    committed_log[j] := 0;
    peer_log[j] := 0;
  end;
  committed_bytes := 0;
  dupacks := 0;
  persist_on := false;
  rcv_nxt := ISS1;
  peer_buffered := 0;
  peer_fin := false;
  undefine to_peer;
  to_peer_cnt := 0;
  undefine to_sender;
  to_sender_cnt := 0;
end;

-- PROPERTIES
invariant "SND.UNA at or before SND.NXT"
  in_flight() <= PEER_BUF + 1;

invariant "descriptors tile the unacknowledged data"
  forall j: desc_idx_t do
    j + 1 < desc_cnt -> seq_add(desc[j].seq, desc[j].len) = desc[j + 1].seq
  end
  & (desc_cnt > 0 -> seq_dist(desc[0].seq, snd_una) < desc[0].len
                     & seq_dist(snd_una, seq_add(desc[desc_cnt - 1].seq, desc[desc_cnt - 1].len))
                       = seq_dist(snd_una, snd_nxt) - (fin_sent ? 1 : 0))
  & (desc_cnt = 0 -> seq_dist(snd_una, snd_nxt) = ((fin_sent & snd_una = fin_seq) ? 1 : 0));

invariant "SND.NXT counts exactly the committed bytes"
  stream_off(snd_nxt) = committed_bytes + (fin_sent ? 1 : 0);

invariant "peer holds a prefix of the committed stream"
  forall j: off_t do
    j < stream_off(rcv_nxt) - (peer_fin ? 1 : 0) -> peer_log[j] = committed_log[j] & peer_log[j] != 0
  end;

invariant "one order on the wire, the oldest undecided"
  link_busy -> (queue_len > 0 & queue[0] = link_slot & slots[link_slot].state = S_RUN);

invariant "FIN only after every armed order is final and the host segment is sent"
  fin_sent -> (queue_len = 0 & !host_pending);

liveness "the stream and FIN can always be delivered"
  finished();
