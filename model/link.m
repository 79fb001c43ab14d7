-- Cross-cluster link and its restart handshake, message level

const
  OUT: 2;
  TAGS: 4;
  SEQS: 4;
  FLIT_DEPTH: 2;
  ACK_DEPTH: 2;
  RESETS: 2;

  -- Design choices. The formal models document gives the counterexample
  -- that each one avoids, or says that there is none.
  DRAIN_AFTER_RESET: true;
  SYNC_ANSWERS_WAIT: true;
  ACK_NOT_SLOWER: true;
  SACK_AT_BOUNDARY: true;
  ENGINE_WAITS_FOR_LINK: false;

type
  side_t: 0..1;
  tag_t: 0..TAGS-1;
  seq_t: 0..SEQS-1;
  count_t: 0..OUT;
  kind_t: enum { HDR, ADDR, SYNC, SYNC_ACK };

  flit_t: record
    kind: kind_t;
    tag: tag_t;
    seq: seq_t;
    ahead: 0..ACK_DEPTH;
  end;

  flit_chan_t: record
    n: 0..FLIT_DEPTH;
    slot: array [0..FLIT_DEPTH-1] of flit_t;
  end;

  ack_chan_t: record
    n: 0..ACK_DEPTH;
    slot: array [0..ACK_DEPTH-1] of tag_t;
  end;

  phase_t: enum { DRAIN, WAIT, RUN };
  rx_t: enum { EMPTY, HALF, FULL };
  eng_t: enum { IDLE, REMOTE, GLOBAL, GLOBAL_WAIT };

  node_t: record
    -- restart
    phase: phase_t;
    need_sync: boolean;
    sack_expected: boolean;
    need_sack: boolean;

    -- transmit
    out_tag: tag_t;
    out_n: count_t;
    sent_n: count_t;
    half: boolean;

    -- receive
    rx: rx_t;
    rx_tag: tag_t;
    rx_seq: seq_t;

    -- invalidation engine
    eng: eng_t;
    eng_tag: tag_t;
    eng_seq: seq_t;

    -- Checker state: the last peer command applied in this stream, and
    -- whether our L1s or TLB may still hold an entry that the peer's
    -- command covers. Reset leaves the L1s alone.
    last_seq: seq_t;
    stale: array [seq_t] of boolean;
  end;

var
  node: array [side_t] of node_t;
  flits: array [side_t] of flit_chan_t;
  acks: array [side_t] of ack_chan_t;
  resets_left: 0..RESETS;

function peer(i: side_t): side_t;
begin
  return 1 - i;
end;

function ls_ready(i: side_t): boolean;
begin
  return node[i].phase = RUN & node[i].out_n < OUT;
end;

-- Channels

procedure push_flit(i: side_t; kind: kind_t; tag: tag_t; seq: seq_t; with_id: boolean);
var
  k: 0..FLIT_DEPTH-1;
begin
  assert flits[i].n < FLIT_DEPTH "flit channel overflow";
  k := flits[i].n;
  flits[i].slot[k].kind := kind;
  if with_id then
    flits[i].slot[k].tag := tag;
    flits[i].slot[k].seq := seq;
  end;
  if ACK_NOT_SLOWER then
    flits[i].slot[k].ahead := acks[i].n;
  else
    flits[i].slot[k].ahead := 0;
  end;
  flits[i].n := flits[i].n + 1;
end;

procedure pop_flit(i: side_t);
begin
  for k := 0 to FLIT_DEPTH-2 do
    if k + 1 < flits[i].n then
      flits[i].slot[k] := flits[i].slot[k+1];
    end;
  end;
  flits[i].n := flits[i].n - 1;
  undefine flits[i].slot[flits[i].n];
end;

procedure push_ack(i: side_t; tag: tag_t);
begin
  assert acks[i].n < ACK_DEPTH "ack channel overflow";
  acks[i].slot[acks[i].n] := tag;
  acks[i].n := acks[i].n + 1;
end;

procedure pop_ack(i: side_t);
begin
  for k := 0 to ACK_DEPTH-2 do
    if k + 1 < acks[i].n then
      acks[i].slot[k] := acks[i].slot[k+1];
    end;
  end;
  acks[i].n := acks[i].n - 1;
  undefine acks[i].slot[acks[i].n];
  for k := 0 to FLIT_DEPTH-1 do
    if k < flits[i].n then
      if flits[i].slot[k].ahead > 0 then
        flits[i].slot[k].ahead := flits[i].slot[k].ahead - 1;
      end;
    end;
  end;
end;

function holds_sack(i: side_t): boolean;
begin
  for k := 0 to FLIT_DEPTH-1 do
    if k < flits[i].n then
      if flits[i].slot[k].kind = SYNC_ACK then
        return true;
      end;
    end;
  end;
  return false;
end;

-- The drain timer stands for this condition: the peer has answered every
-- SYNC and acknowledged every command that we sent before our reset, and
-- the answers have arrived and been dropped.
function drained(i: side_t): boolean;
var
  j: side_t;
begin
  j := peer(i);
  return flits[i].n = 0 & !node[j].need_sack & node[j].rx != FULL
         & node[j].eng != REMOTE & acks[j].n = 0 & !holds_sack(j);
end;

-- Renumber the command identities of one direction so that the oldest
-- outstanding command is always 0. The identities only serve the checks,
-- and states that differ only in numbering are stored once.

function shift(s: seq_t; d: seq_t): seq_t;
begin
  return (s + SEQS - d) % SEQS;
end;

procedure renumber(i: side_t; d: seq_t);
var
  j: side_t;
  stale: array [seq_t] of boolean;
begin
  j := peer(i);
  for k := 0 to FLIT_DEPTH-1 do
    if k < flits[i].n then
      if !isundefined(flits[i].slot[k].seq) then
        flits[i].slot[k].seq := shift(flits[i].slot[k].seq, d);
      end;
    end;
  end;
  if !isundefined(node[j].rx_seq) then
    node[j].rx_seq := shift(node[j].rx_seq, d);
  end;
  if !isundefined(node[j].eng_seq) then
    node[j].eng_seq := shift(node[j].eng_seq, d);
  end;
  if !isundefined(node[j].last_seq) then
    node[j].last_seq := shift(node[j].last_seq, d);
  end;
  for k: seq_t do
    stale[k] := node[j].stale[(k + d) % SEQS];
  end;
  node[j].stale := stale;
end;

-- Reset of one node

procedure reset_node(i: side_t);
var
  j: side_t;
begin
  j := peer(i);

  -- commands lost with the reset leave the checked property
  for k := 0 to OUT-1 do
    if k < node[i].out_n then
      node[j].stale[k] := false;
    end;
  end;
  renumber(i, node[i].out_n);

  if DRAIN_AFTER_RESET then
    node[i].phase := DRAIN;
    node[i].need_sync := false;
  else
    node[i].phase := WAIT;
    node[i].need_sync := true;
  end;
  node[i].sack_expected := false;
  node[i].need_sack := false;
  node[i].out_tag := 0;
  node[i].out_n := 0;
  node[i].sent_n := 0;
  node[i].half := false;
  node[i].rx := EMPTY;
  undefine node[i].rx_tag;
  undefine node[i].rx_seq;
  node[i].eng := IDLE;
  undefine node[i].eng_tag;
  undefine node[i].eng_seq;
  undefine node[i].last_seq;
  undefine node[j].last_seq;
end;

startstate "both sides leave reset"
  for i: side_t do
    undefine node[i];
    node[i].out_n := 0;
    for k: seq_t do
      node[i].stale[k] := false;
    end;
    flits[i].n := 0;
    undefine flits[i].slot;
    acks[i].n := 0;
    undefine acks[i].slot;
  end;
  for i: side_t do
    reset_node(i);
  end;
  resets_left := RESETS;
end;

ruleset i: side_t do

  -- Reset in mid-traffic. The flits and acknowledges already on the wires
  -- either survive or are lost with the sender's pipeline registers.
  ruleset lose: boolean do
    rule "reset one side"
      resets_left > 0
    ==>
      resets_left := resets_left - 1;
      reset_node(i);
      if lose then
        flits[i].n := 0;
        undefine flits[i].slot;
        acks[i].n := 0;
        undefine acks[i].slot;
      end;
    end;
  end;

  rule "drain timer expires"
    node[i].phase = DRAIN & drained(i)
  ==>
    node[i].phase := WAIT;
    node[i].need_sync := true;
  end;

  -- Transmit

  rule "send SYNC"
    node[i].need_sync & flits[i].n < FLIT_DEPTH
  ==>
    push_flit(i, SYNC, 0, 0, false);
    node[i].need_sync := false;
    node[i].sack_expected := true;
  end;

  rule "send SYNC_ACK"
    !node[i].need_sync & node[i].need_sack & flits[i].n < FLIT_DEPTH
    & (!SACK_AT_BOUNDARY | (!node[i].half & node[i].eng != REMOTE))
  ==>
    push_flit(i, SYNC_ACK, 0, 0, false);
    node[i].need_sack := false;
    node[i].sent_n := 0;
    node[i].half := false;
  end;

  rule "send command header"
    node[i].phase = RUN & !node[i].need_sack & !node[i].half
    & node[i].sent_n < node[i].out_n & flits[i].n < FLIT_DEPTH
  ==>
    push_flit(i, HDR, (node[i].out_tag + node[i].sent_n) % TAGS,
              node[i].sent_n, true);
    node[i].half := true;
  end;

  rule "send command address"
    node[i].phase = RUN & node[i].half & flits[i].n < FLIT_DEPTH
  ==>
    push_flit(i, ADDR, (node[i].out_tag + node[i].sent_n) % TAGS,
              node[i].sent_n, true);
    node[i].half := false;
    node[i].sent_n := node[i].sent_n + 1;
  end;

  -- Receive a flit from the peer

  rule "receive flit"
    flits[peer(i)].n > 0 & flits[peer(i)].slot[0].ahead = 0 & node[i].rx != FULL
  ==>
  var
    f: flit_t;
  begin
    f := flits[peer(i)].slot[0];
    pop_flit(peer(i));

    switch node[i].phase
      case DRAIN:

      case WAIT:
        switch f.kind
          case SYNC_ACK:
            if !node[i].sack_expected then
              error "SYNC_ACK before our SYNC";
            end;
            node[i].sack_expected := false;
            node[i].phase := RUN;
          case SYNC:
            -- The peer has been reset too and owes us nothing, so its
            -- SYNC also answers ours.
            node[i].need_sack := true;
            if SYNC_ANSWERS_WAIT & !node[i].need_sync then
              node[i].phase := RUN;
            end;
          case HDR, ADDR:
        end;

      case RUN:
        switch f.kind
          case HDR:
            if node[i].rx != EMPTY then
              error "header while a command is half received";
            end;
            node[i].rx := HALF;
            node[i].rx_tag := f.tag;
            node[i].rx_seq := f.seq;
          case ADDR:
            if node[i].rx != HALF then
              error "address flit without a header";
            end;
            assert f.seq = node[i].rx_seq "address flit of another command";
            node[i].rx := FULL;
          case SYNC:
            node[i].rx := EMPTY;
            undefine node[i].rx_tag;
            undefine node[i].rx_seq;
            node[i].need_sack := true;
            undefine node[i].last_seq;
          case SYNC_ACK:
            if !node[i].sack_expected then
              error "SYNC_ACK with no SYNC outstanding";
            end;
            node[i].sack_expected := false;
        end;
    end;
  end;

  -- Receive an acknowledge of one of our commands

  rule "receive acknowledge"
    acks[peer(i)].n > 0
  ==>
  var
    tag: tag_t;
    j: side_t;
  begin
    j := peer(i);
    tag := acks[j].slot[0];
    pop_ack(j);

    if node[i].phase = RUN then
      if node[i].sent_n = 0 then
        error "acknowledge with no command sent";
      end;
      if tag != node[i].out_tag then
        error "acknowledge out of order";
      end;
      assert !node[j].stale[0] "acknowledged while the peer may still hit";
      node[i].out_tag := (node[i].out_tag + 1) % TAGS;
      renumber(i, 1);
      node[i].out_n := node[i].out_n - 1;
      node[i].sent_n := node[i].sent_n - 1;
    end;
  end;

  -- Invalidation engine

  rule "engine starts a remote command"
    node[i].eng = IDLE & node[i].rx = FULL
  ==>
    if !isundefined(node[i].last_seq) then
      assert node[i].rx_seq = (node[i].last_seq + 1) % SEQS "remote command lost, duplicated or reordered";
    end;
    node[i].last_seq := node[i].rx_seq;
    node[i].eng := REMOTE;
    node[i].eng_tag := node[i].rx_tag;
    node[i].eng_seq := node[i].rx_seq;
    node[i].rx := EMPTY;
    undefine node[i].rx_tag;
    undefine node[i].rx_seq;
  end;

  rule "engine completes a remote command"
    node[i].eng = REMOTE & acks[i].n < ACK_DEPTH
  ==>
    node[i].stale[node[i].eng_seq] := false;
    push_ack(i, node[i].eng_tag);
    node[i].eng := IDLE;
    undefine node[i].eng_tag;
    undefine node[i].eng_seq;
  end;

  rule "engine commits to a global command"
    ENGINE_WAITS_FOR_LINK & node[i].eng = IDLE
  ==>
    node[i].eng := GLOBAL_WAIT;
  end;

  -- The engine starts a global command only in a cycle in which the link
  -- takes it, so it never holds waiting for the peer.
  rule "engine starts a global command"
    (node[i].eng = GLOBAL_WAIT | (!ENGINE_WAITS_FOR_LINK & node[i].eng = IDLE))
    & ls_ready(i)
  ==>
  var
    seq: seq_t;
  begin
    seq := node[i].out_n;
    assert !node[peer(i)].stale[seq] "command identity reused while live";
    node[peer(i)].stale[seq] := true;
    node[i].out_n := node[i].out_n + 1;
    node[i].eng := GLOBAL;
  end;

  rule "engine completes a global command"
    node[i].eng = GLOBAL
  ==>
    node[i].eng := IDLE;
  end;

end;

invariant "sent commands are outstanding"
  forall i: side_t do node[i].sent_n <= node[i].out_n end;

invariant "nothing is sent before the restart finishes"
  forall i: side_t do node[i].phase != RUN -> node[i].out_n = 0 end;

liveness "every command is acknowledged and the link settles"
  forall i: side_t do
    node[i].phase = RUN & !node[i].need_sync & !node[i].need_sack
    & node[i].out_n = 0 & node[i].rx = EMPTY & node[i].eng = IDLE
    & flits[i].n = 0 & acks[i].n = 0
  end;
