-- ============================================================================
-- sn_link.m : two nodes and the input bridge, word by word
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================
-- Bus width 16 (one header word, two data words), PACKET_WORDS 2 and a
-- FIFO of 2 words stand for the real sizes. scripts/model.sh overrides the
-- second group per run.
const
  HEADER_WORDS    : 1;
  DATA_WORDS      : 2;
  PAYLOAD_WORDS   : 2;
  RESERVED_LENGTH : 2;
  FIFO_DEPTH      : 2;

  PACKETS         : 2;
  RESETS          : 1;
  TESTER_EXTRAS   : 1;
  FULL_MENU       : 0;
  CHECK_PROGRESS  : 1;

  CONTROL_LENGTH  : HEADER_WORDS + DATA_WORDS + 1;
  SCAN_LENGTH     : HEADER_WORDS + PAYLOAD_WORDS;
  MAX_LENGTH      : CONTROL_LENGTH;
  POINTER_RANGE   : 2 * FIFO_DEPTH;

  -- bus stages, each one word wide
  TESTER_OUT      : 0;
  A_OUT           : 1;
  BRIDGE_OUT      : 2;
  B_OUT           : 3;

  NODE_A          : 0;
  NODE_B          : 1;

-- ============================================================================
-- Types
-- ============================================================================
type
  PacketIndex : 0..PACKETS - 1;
  PacketCount : 0..PACKETS;
  Position    : 0..MAX_LENGTH;
  NextIndex   : 0..MAX_LENGTH + 1;
  Stage       : 0..3;
  NodeIndex   : 0..1;
  Pointer     : 0..POINTER_RANGE - 1;
  Slot        : 0..FIFO_DEPTH - 1;

  Kind        : enum { RESERVED, WRITE, READ, SCAN };
  Address     : enum { TO_A, TO_B, TO_MISSING, BROADCAST };
  Owner       : enum { TESTER, OWNER_A, OWNER_B };
  Frame       : enum { HUNT, BUSY, PASS };
  WriteState  : enum { W_RUN, W_REQUEST, W_ACK };
  ReadState   : enum { R_RUN, R_HOLD, R_DRAIN };

  -- kind and address exist on a start of packet only. packet and position
  -- are the tester's labels, which no node reads.
  Word : record
    sop      : boolean;
    mark     : boolean;
    kind     : Kind;
    address  : Address;
    taken    : 0..2;
    owner    : Owner;
    packet   : PacketIndex;
    position : Position;
    era      : 0..RESETS;
    in_reset : boolean;
  end;

  -- seen_* is the checker's record of the run of words the node took
  Node : record
    reset       : boolean;
    frame       : Frame;
    count       : Position;
    kind        : Kind;
    address     : Address;
    overflow    : boolean;
    seen_packet : PacketIndex;
    seen_next   : NextIndex;
    seen_whole  : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  -- tester
  tester_packet   : PacketCount;
  tester_position : Position;
  tester_extras   : 0..TESTER_EXTRAS;
  packet_kind     : array [PacketIndex] of Kind;
  packet_address  : array [PacketIndex] of Address;
  resets_used     : 0..RESETS;

  stage_valid     : array [Stage] of boolean;
  stage_word      : array [Stage] of Word;

  node            : array [NodeIndex] of Node;

  -- bridge write half, sn_in_clk
  write_reset     : boolean;
  write_state     : WriteState;
  write_drop      : boolean;
  write_mark      : boolean;
  write_pointer   : Pointer;
  write_seen_read : Pointer;
  write_seen_hold : boolean;

  -- bridge read half, clk, reset together with node B
  read_reset      : boolean;
  read_state      : ReadState;
  read_pointer    : Pointer;
  read_seen_write : Pointer;
  read_seen_req   : boolean;
  read_seen_ack   : boolean;

  fifo            : array [Slot] of Word;

  -- checker records
  cut             : array [PacketIndex] of boolean;
  whole_at        : array [NodeIndex] of array [PacketIndex] of boolean;
  committed       : array [NodeIndex] of array [PacketIndex] of boolean;
  answered        : array [NodeIndex] of array [PacketIndex] of boolean;
  shifted         : array [NodeIndex] of array [PacketIndex] of boolean;
  delivered       : array [PacketIndex] of boolean;
  sink_started    : boolean;
  sink_packet     : PacketIndex;
  sink_position   : Position;
  sink_whole      : boolean;
  sink_fields     : boolean;
  overflow_unread : boolean;
  era             : 0..RESETS;
  oldest_era      : 0..RESETS;
  episode_cause   : boolean;
  episode_write   : boolean;
  episode_read    : boolean;
  after_episode   : boolean;

-- ============================================================================
-- Packet rules
-- ============================================================================
function KindLength(kind : Kind) : Position;
begin
  switch kind
  case WRITE, READ:
    return CONTROL_LENGTH;
  case SCAN:
    return SCAN_LENGTH;
  else
    return RESERVED_LENGTH;
  endswitch;
end;

function PacketLength(packet : PacketIndex) : Position;
begin
  return KindLength(packet_kind[packet]);
end;

function NodeAddress(n : NodeIndex) : Address;
begin
  if n = NODE_A then
    return TO_A;
  endif;
  return TO_B;
end;

function NodeOwner(n : NodeIndex) : Owner;
begin
  if n = NODE_A then
    return OWNER_A;
  endif;
  return OWNER_B;
end;

-- node A's slice is in payload word 0, node B's in payload word 1
function SliceWord(n : NodeIndex) : Position;
begin
  return HEADER_WORDS + n;
end;

function InStage(n : NodeIndex) : Stage;
begin
  if n = NODE_A then
    return TESTER_OUT;
  endif;
  return BRIDGE_OUT;
end;

function OutStage(n : NodeIndex) : Stage;
begin
  if n = NODE_A then
    return A_OUT;
  endif;
  return B_OUT;
end;

-- what the tester must see in a word of a packet that arrived whole
function ExpectedOwner(packet : PacketIndex; position : Position) : Owner;
var
  kind    : Kind;
  address : Address;
begin
  kind    := packet_kind[packet];
  address := packet_address[packet];
  if kind = READ & position >= HEADER_WORDS & position < HEADER_WORDS + DATA_WORDS then
    if address = TO_A then
      return OWNER_A;
    elsif address = TO_B then
      return OWNER_B;
    endif;
  elsif kind = SCAN & position = SliceWord(NODE_A) then
    return OWNER_A;
  elsif kind = SCAN & position = SliceWord(NODE_B) then
    return OWNER_B;
  endif;
  return TESTER;
end;

function ExpectedTaken(packet : PacketIndex; position : Position) : 0..2;
var
  kind    : Kind;
  address : Address;
begin
  kind    := packet_kind[packet];
  address := packet_address[packet];
  if position != CONTROL_LENGTH - 1 | !(kind = WRITE | kind = READ) then
    return 0;
  endif;
  if address = TO_A | address = TO_B then
    return 1;
  elsif address = BROADCAST & kind = WRITE then
    return 2;
  endif;
  return 0;
end;

function ExpectCommit(n : NodeIndex; packet : PacketIndex) : boolean;
begin
  return packet_kind[packet] = WRITE
       & (packet_address[packet] = NodeAddress(n) | packet_address[packet] = BROADCAST);
end;

function ExpectAnswer(n : NodeIndex; packet : PacketIndex) : boolean;
begin
  return packet_kind[packet] = READ & packet_address[packet] = NodeAddress(n);
end;

-- ============================================================================
-- Checker helpers
-- ============================================================================

-- marked words still on their way to node B
function MarksInFlight() : boolean;
begin
  return (exists slot : Slot do !isundefined(fifo[slot].sop) & fifo[slot].mark endexists)
       | (stage_valid[BRIDGE_OUT] & stage_word[BRIDGE_OUT].mark);
end;

-- A dropped word cuts its packet, unless it lies past the packet's end. Only
-- a reset may drop an overflow marker.
procedure Lose(w : Word);
begin
  if w.mark then
    assert episode_cause "overflow marker lost without a reset";
  endif;
  if w.position < PacketLength(w.packet) then
    cut[w.packet] := true;
  endif;
end;

-- the run of words a node has taken, to tell whole packets from short ones
procedure Track(n : NodeIndex; w : Word);
begin
  if w.position = 0 then
    node[n].seen_packet := w.packet;
    node[n].seen_next   := 1;
    node[n].seen_whole  := true;
  elsif !isundefined(node[n].seen_whole) & node[n].seen_whole
      & node[n].seen_packet = w.packet & node[n].seen_next = w.position then
    node[n].seen_next := node[n].seen_next + 1;
  else
    undefine node[n].seen_packet;
    undefine node[n].seen_next;
    node[n].seen_whole := false;
  endif;
  if node[n].seen_whole & w.position = PacketLength(w.packet) - 1 then
    whole_at[n][w.packet] := true;
  endif;
end;

procedure CheckAction(n : NodeIndex; w : Word);
begin
  assert node[n].seen_whole & node[n].seen_packet = w.packet
       & w.position = PacketLength(w.packet) - 1
       "node acted on a packet that is not whole";
end;

-- An episode ends once both halves run and every handshake view is quiet.
procedure EndEpisodeIfQuiet();
begin
  if write_state = W_RUN & read_state = R_RUN & !write_reset & !read_reset
     & !write_seen_hold & !read_seen_req & !read_seen_ack then
    if episode_cause then
      cover "episode after a write-side reset alone" episode_write & !episode_read;
      cover "episode after a read-side reset alone" episode_read & !episode_write;
      cover "episode after both resets" RESETS < 2 | (episode_read & episode_write);
      after_episode := true;
    endif;
    episode_cause := false;
    episode_write := false;
    episode_read  := false;
  endif;
end;

-- ============================================================================
-- Node under test
-- ============================================================================
procedure ResetNode(n : NodeIndex);
begin
  node[n].frame    := HUNT;
  node[n].overflow := false;
  undefine node[n].count;
  undefine node[n].kind;
  undefine node[n].address;
  undefine node[n].seen_packet;
  undefine node[n].seen_next;
  undefine node[n].seen_whole;
end;

procedure EndFrame(n : NodeIndex);
begin
  node[n].frame := PASS;
  undefine node[n].count;
  undefine node[n].kind;
  undefine node[n].address;
end;

-- one valid word through a node out of reset
procedure NodeWord(n : NodeIndex; var w : Word);
begin
  Track(n, w);

  -- framing
  if w.sop then
    if w.mark then
      assert n = NODE_B "overflow marker ahead of the bridge";
      assert overflow_unread "overflow marker without an overflow";
      node[n].overflow := true;
      w.mark           := false;
      overflow_unread  := write_mark | MarksInFlight();
    endif;
    node[n].frame   := BUSY;
    node[n].count   := 1;
    node[n].kind    := w.kind;
    node[n].address := w.address;
    if w.kind = RESERVED then
      EndFrame(n);
    endif;
  elsif w.mark then
    error "overflow marker on a word that is not a start of packet";
  elsif node[n].frame = BUSY then
    node[n].count := node[n].count + 1;
  endif;

  if node[n].frame = BUSY then
    -- fields replaced as the word passes
    if node[n].kind = READ & node[n].address = NodeAddress(n)
       & node[n].count > HEADER_WORDS & node[n].count <= HEADER_WORDS + DATA_WORDS then
      w.owner := NodeOwner(n);
    endif;
    if node[n].kind = SCAN & node[n].count = SliceWord(n) + 1 then
      w.owner := NodeOwner(n);
    endif;

    -- last word of the packet
    if node[n].count = KindLength(node[n].kind) then
      if node[n].kind = WRITE
         & (node[n].address = NodeAddress(n) | node[n].address = BROADCAST) then
        CheckAction(n, w);
        assert !committed[n][w.packet] "write committed twice";
        committed[n][w.packet] := true;
        w.taken := w.taken + 1;
      elsif node[n].kind = READ & node[n].address = NodeAddress(n) then
        CheckAction(n, w);
        assert !answered[n][w.packet] "read answered twice";
        answered[n][w.packet] := true;
        w.taken := w.taken + 1;
      elsif node[n].kind = SCAN then
        CheckAction(n, w);
        assert !shifted[n][w.packet] "scan shifted twice";
        shifted[n][w.packet] := true;
      endif;
      EndFrame(n);
    endif;
  endif;
end;

-- ============================================================================
-- Bridge under test
-- ============================================================================
function WriteFull() : boolean;
var
  used : 0..POINTER_RANGE - 1;
begin
  used := (write_pointer + POINTER_RANGE - write_seen_read) % POINTER_RANGE;
  assert used <= FIFO_DEPTH "write side sees more than a full FIFO";
  return used = FIFO_DEPTH;
end;

procedure FifoWrite(w : Word);
var
  slot : Slot;
begin
  slot := write_pointer % FIFO_DEPTH;
  assert isundefined(fifo[slot].sop) "write over an unread word";
  fifo[slot]          := w;
  fifo[slot].era      := era;
  fifo[slot].in_reset := read_reset;
  write_pointer := (write_pointer + 1) % POINTER_RANGE;
end;

procedure Overflow(w : Word);
begin
  cover "overflow at the header" w.position = 0;
  cover "overflow at word 1" w.position = 1;
  cover "overflow at word 2" w.position = 2;
  cover "overflow at the status word" w.position = CONTROL_LENGTH - 1 & packet_kind[w.packet] = WRITE;
  cover "overflow on a marked start of packet" w.sop & write_mark;
  Lose(w);
  write_drop      := true;
  write_mark      := true;
  overflow_unread := true;
end;

-- the words between the two pointers are lost when the write pointer clears
procedure Flush();
begin
  for slot : Slot do
    if !isundefined(fifo[slot].sop) then
      cover "flush loses a word" true;
      Lose(fifo[slot]);
      undefine fifo[slot];
    endif;
  endfor;
end;

-- ============================================================================
-- Start
-- ============================================================================
startstate "both resets released, bridge running"
begin
  tester_packet   := 0;
  tester_position := 0;
  tester_extras   := 0;
  resets_used     := 0;
  undefine packet_kind;
  undefine packet_address;

  for s : Stage do
    stage_valid[s] := false;
    undefine stage_word[s];
  endfor;

  for n : NodeIndex do
    node[n].reset := false;
    ResetNode(n);
  endfor;

  write_reset     := false;
  write_state     := W_RUN;
  write_drop      := true;
  write_mark      := false;
  write_pointer   := 0;
  write_seen_read := 0;
  write_seen_hold := false;
  read_reset      := false;
  read_state      := R_RUN;
  read_pointer    := 0;
  read_seen_write := 0;
  read_seen_req   := false;
  read_seen_ack   := false;
  undefine fifo;

  for p : PacketIndex do
    cut[p]       := false;
    delivered[p] := false;
    for n : NodeIndex do
      whole_at[n][p]  := false;
      committed[n][p] := false;
      answered[n][p]  := false;
      shifted[n][p]   := false;
    endfor;
  endfor;
  sink_started    := false;
  undefine sink_packet;
  undefine sink_position;
  sink_whole      := false;
  sink_fields     := false;
  overflow_unread := false;
  era             := 0;
  oldest_era      := 0;
  episode_cause   := false;
  episode_write   := false;
  episode_read    := false;
  after_episode   := false;
end;

-- ============================================================================
-- Tester
-- ============================================================================
ruleset kind : Kind; address : Address do
  rule "tester starts a packet"
    tester_packet < PACKETS & tester_position = 0 & !stage_valid[TESTER_OUT]
    & (kind = WRITE | kind = READ | address = TO_A)
    & (FULL_MENU = 1 | (kind = WRITE & address = BROADCAST) | (kind = READ & address = TO_B))
  ==>
  var
    w : Word;
  begin
    packet_kind[tester_packet]    := kind;
    packet_address[tester_packet] := address;
    w.sop      := true;
    w.mark     := false;
    w.kind     := kind;
    w.address  := address;
    w.taken    := 0;
    w.owner    := TESTER;
    w.packet   := tester_packet;
    w.position := 0;
    undefine w.era;
    undefine w.in_reset;
    stage_word[TESTER_OUT]  := w;
    stage_valid[TESTER_OUT] := true;
    tester_position         := 1;
  end;
endruleset;

rule "tester sends the next word"
  tester_packet < PACKETS & tester_position > 0
  & tester_position < PacketLength(tester_packet) & !stage_valid[TESTER_OUT]
==>
var
  w : Word;
begin
  w.sop      := false;
  w.mark     := false;
  undefine w.kind;
  undefine w.address;
  w.taken    := 0;
  w.owner    := TESTER;
  w.packet   := tester_packet;
  w.position := tester_position;
  undefine w.era;
  undefine w.in_reset;
  stage_word[TESTER_OUT]  := w;
  stage_valid[TESTER_OUT] := true;
  tester_position         := tester_position + 1;
end;

rule "tester ends a packet"
  tester_packet < PACKETS & tester_position > 0
  & tester_position = PacketLength(tester_packet)
==>
begin
  tester_packet   := tester_packet + 1;
  tester_position := 0;
end;

-- a stray word after the end, which every node must ignore
rule "tester sends a word past the end"
  tester_packet < PACKETS & tester_position > 0
  & tester_position = PacketLength(tester_packet)
  & tester_extras < TESTER_EXTRAS & !stage_valid[TESTER_OUT]
==>
var
  w : Word;
begin
  w.sop      := false;
  w.mark     := false;
  undefine w.kind;
  undefine w.address;
  w.taken    := 0;
  w.owner    := TESTER;
  w.packet   := tester_packet;
  w.position := tester_position;
  undefine w.era;
  undefine w.in_reset;
  stage_word[TESTER_OUT]  := w;
  stage_valid[TESTER_OUT] := true;
  tester_extras           := tester_extras + 1;
  tester_packet           := tester_packet + 1;
  tester_position         := 0;
end;

-- a cut upstream of node A
rule "tester cuts a packet short"
  tester_packet < PACKETS & tester_position > 0
  & tester_position < PacketLength(tester_packet) & tester_extras < TESTER_EXTRAS
==>
begin
  cut[tester_packet] := true;
  tester_extras      := tester_extras + 1;
  tester_packet      := tester_packet + 1;
  tester_position    := 0;
end;

-- ============================================================================
-- Nodes
-- ============================================================================
ruleset n : NodeIndex do
  rule "node takes a word"
    stage_valid[InStage(n)] & (node[n].reset | !stage_valid[OutStage(n)])
  ==>
  var
    w : Word;
  begin
    w := stage_word[InStage(n)];
    stage_valid[InStage(n)] := false;
    undefine stage_word[InStage(n)];

    if node[n].reset then
      cover "node drops a word in reset" true;
      Lose(w);
      overflow_unread := write_mark | MarksInFlight();
    elsif node[n].frame = HUNT & !w.sop then
      cover "node drops a word before the first start of packet" w.position < PacketLength(w.packet);
      Lose(w);
    else
      NodeWord(n, w);
      stage_word[OutStage(n)]  := w;
      stage_valid[OutStage(n)] := true;
    endif;
  end;
endruleset;

rule "node A reset asserts"
  resets_used < RESETS & !node[NODE_A].reset
==>
begin
  resets_used          := resets_used + 1;
  node[NODE_A].reset   := true;
  ResetNode(NODE_A);
end;

rule "node A reset releases"
  node[NODE_A].reset
==>
begin
  node[NODE_A].reset := false;
end;

-- ============================================================================
-- Bridge write half
-- ============================================================================
rule "bridge takes a word"
  stage_valid[A_OUT]
==>
var
  w : Word;
begin
  w := stage_word[A_OUT];
  stage_valid[A_OUT] := false;
  undefine stage_word[A_OUT];

  if write_reset | write_state != W_RUN then
    Lose(w);
  elsif w.sop & !WriteFull() then
    w.mark := write_mark;
    FifoWrite(w);
    write_mark := false;
    write_drop := false;
  elsif w.sop then
    Overflow(w);
  elsif write_drop then
    Lose(w);
  elsif WriteFull() then
    Overflow(w);
  else
    FifoWrite(w);
  endif;
end;

rule "write side samples the read pointer"
  write_state = W_RUN & !write_reset & write_seen_read != read_pointer
==>
begin
  write_seen_read := read_pointer;
end;

-- Each side's reset clears its views of the other side, so the first view
-- after a reset is a fresh sample.
rule "write side samples the hold"
  !write_reset & write_seen_hold != (read_state = R_HOLD)
==>
begin
  write_seen_hold := (read_state = R_HOLD);
  EndEpisodeIfQuiet();
end;

rule "write side clears for the hold"
  !write_reset & write_state != W_ACK & write_seen_hold
==>
begin
  -- a clear that changes nothing is harmless, a jump under a live
  -- synchronizer is not
  assert read_state != R_RUN | write_pointer = 0
    "write pointer cleared while the read side runs";
  if write_state = W_RUN then
    assert episode_cause "write side held without a reset";
  endif;
  -- a pending or queued overflow report is forgotten with the FIFO contents
  Flush();
  write_pointer   := 0;
  write_seen_read := 0;
  write_drop      := true;
  write_mark      := false;
  overflow_unread := MarksInFlight();
  write_state     := W_ACK;
end;

rule "write side resumes"
  !write_reset & write_state = W_ACK & !write_seen_hold
==>
begin
  write_state := W_RUN;
  EndEpisodeIfQuiet();
end;

-- Integration rule: a reset of one side of the bridge starts while the bridge
-- is quiet or while the other side is still in reset.
rule "write side reset asserts"
  resets_used < RESETS & !write_reset & (!episode_cause | read_reset)
==>
begin
  resets_used     := resets_used + 1;
  era             := era + 1;
  episode_cause   := true;
  episode_write   := true;
  after_episode   := false;
  write_reset     := true;
  write_state     := W_REQUEST;
  write_drop      := true;
  write_mark      := false;
  write_seen_hold := false;
  write_seen_read := 0;
  overflow_unread := MarksInFlight();
end;

rule "write side reset releases"
  write_reset
==>
begin
  write_reset := false;
end;

-- ============================================================================
-- Bridge read half
-- ============================================================================
rule "bridge presents a word"
  read_state = R_RUN & !read_reset & read_pointer != read_seen_write
  & !stage_valid[BRIDGE_OUT]
==>
var
  slot : Slot;
  used : 0..POINTER_RANGE - 1;
  w    : Word;
begin
  used := (read_seen_write + POINTER_RANGE - read_pointer) % POINTER_RANGE;
  assert used <= FIFO_DEPTH "read side sees more than a full FIFO";
  slot := read_pointer % FIFO_DEPTH;
  assert !isundefined(fifo[slot].sop) "read side read an empty slot";
  w := fifo[slot];
  undefine fifo[slot];
  assert w.era >= oldest_era "word from before a reset delivered after it";
  assert !w.in_reset "word taken during the clk-side reset delivered";
  undefine w.era;
  undefine w.in_reset;
  read_pointer := (read_pointer + 1) % POINTER_RANGE;
  stage_word[BRIDGE_OUT]  := w;
  stage_valid[BRIDGE_OUT] := true;
end;

rule "read side samples the write pointer"
  read_state = R_RUN & !read_reset & read_seen_write != write_pointer
==>
begin
  read_seen_write := write_pointer;
end;

rule "read side samples the request"
  !read_reset & read_seen_req != (write_state = W_REQUEST)
==>
begin
  read_seen_req := (write_state = W_REQUEST);
  EndEpisodeIfQuiet();
end;

rule "read side samples the acknowledge"
  !read_reset & read_seen_ack != (write_state = W_ACK)
==>
begin
  read_seen_ack := (write_state = W_ACK);
  EndEpisodeIfQuiet();
end;

rule "read side holds for a request"
  !read_reset & read_state = R_RUN & read_seen_req
==>
begin
  assert episode_cause "read side held without a reset";
  read_state      := R_HOLD;
  read_seen_write := 0;
end;

rule "read side clears"
  !read_reset & read_state = R_HOLD & read_seen_ack & !read_seen_req
==>
begin
  assert write_state != W_RUN | read_pointer = 0
    "read pointer cleared while the write side runs";
  -- every reset so far is now behind both halves
  for slot : Slot do
    assert isundefined(fifo[slot].sop) | fifo[slot].era = era
      "words from before a reset left in the FIFO after the clear";
  endfor;
  oldest_era   := era;
  read_pointer := 0;
  read_state   := R_DRAIN;
end;

rule "read side resumes"
  !read_reset & read_state = R_DRAIN & !read_seen_ack & !read_seen_req
==>
begin
  read_state := R_RUN;
  EndEpisodeIfQuiet();
end;

rule "read side holds again"
  !read_reset & read_state = R_DRAIN & !read_seen_ack & read_seen_req
==>
begin
  assert episode_cause "read side held again without a reset";
  read_state := R_HOLD;
end;

-- rst_n of the node: node B and the read half together
rule "node B reset asserts"
  resets_used < RESETS & !read_reset & (!episode_cause | write_reset)
==>
begin
  resets_used        := resets_used + 1;
  era                := era + 1;
  episode_cause      := true;
  episode_read       := true;
  after_episode      := false;
  read_reset         := true;
  node[NODE_B].reset := true;
  ResetNode(NODE_B);
  read_state         := R_HOLD;
  read_seen_write    := 0;
  read_seen_req      := false;
  read_seen_ack      := false;
  if stage_valid[BRIDGE_OUT] then
    Lose(stage_word[BRIDGE_OUT]);
    stage_valid[BRIDGE_OUT] := false;
    undefine stage_word[BRIDGE_OUT];
  endif;
  overflow_unread    := write_mark | MarksInFlight();
end;

rule "node B reset releases"
  read_reset
==>
begin
  read_reset         := false;
  node[NODE_B].reset := false;
end;

-- ============================================================================
-- Sink
-- ============================================================================
rule "sink takes a word"
  stage_valid[B_OUT]
==>
var
  w : Word;
begin
  w := stage_word[B_OUT];
  stage_valid[B_OUT] := false;
  undefine stage_word[B_OUT];

  assert !w.mark "overflow marker left the node";
  assert w.sop = (w.position = 0) "start of packet flag changed";
  if sink_started then
    assert w.packet > sink_packet | (w.packet = sink_packet & w.position > sink_position)
      "word out of order, repeated or replayed";
  endif;

  -- run of words of one packet
  if w.position = 0 then
    cover "short packet at the sink"
      sink_started & sink_position < PacketLength(sink_packet) - 1;
    sink_whole  := true;
    sink_fields := true;
  elsif !(sink_started & sink_whole & w.packet = sink_packet
          & w.position = sink_position + 1) then
    sink_whole := false;
  endif;
  sink_started  := true;
  sink_packet   := w.packet;
  sink_position := w.position;
  if sink_whole & w.position < PacketLength(w.packet) then
    sink_fields := sink_fields & w.owner = ExpectedOwner(w.packet, w.position)
                 & w.taken = ExpectedTaken(w.packet, w.position);
  endif;

  -- a whole packet
  if sink_whole & w.position = PacketLength(w.packet) - 1 then
    assert !cut[w.packet] "a packet that lost words arrived whole";
    assert sink_fields "replaced fields or status bits wrong";
    for n : NodeIndex do
      assert committed[n][w.packet] = ExpectCommit(n, w.packet) "write commit wrong";
      assert answered[n][w.packet] = ExpectAnswer(n, w.packet) "read answer wrong";
      assert shifted[n][w.packet] = (packet_kind[w.packet] = SCAN) "scan shift wrong";
    endfor;
    delivered[w.packet] := true;
    cover "read of a missing node arrives untaken"
      FULL_MENU = 0 | (packet_kind[w.packet] = READ & packet_address[w.packet] = TO_MISSING);
    cover "broadcast write arrives" packet_kind[w.packet] = WRITE & packet_address[w.packet] = BROADCAST;
    cover "scan packet arrives" FULL_MENU = 0 | packet_kind[w.packet] = SCAN;
    cover "first packet after a reset episode arrives" after_episode;
    cover "packet arrives at node B after an overflow mark" node[NODE_B].overflow;
  endif;
end;

-- ============================================================================
-- Properties
-- ============================================================================
function Finished() : boolean;
begin
  return tester_packet = PACKETS
       & (forall s : Stage do !stage_valid[s] endforall)
       & !write_reset & !read_reset
       & !node[NODE_A].reset
       & write_state = W_RUN & read_state = R_RUN
       & read_pointer = write_pointer;
end;

invariant "every packet that lost no word arrives whole"
  Finished() -> forall p : PacketIndex do delivered[p] = !cut[p] endforall;

invariant "every whole packet acted on exactly where it should"
  Finished() -> forall n : NodeIndex do forall p : PacketIndex do
    committed[n][p] = (whole_at[n][p] & ExpectCommit(n, p))
    & answered[n][p] = (whole_at[n][p] & ExpectAnswer(n, p))
    & shifted[n][p] = (whole_at[n][p] & packet_kind[p] = SCAN)
  endforall endforall;

invariant "an overflow is reported by the next start of packet"
  Finished() -> (!overflow_unread | write_mark);

-- A finished run stays finished, so that a state with no rule left is a hang.
rule "run complete"
  Finished()
==>
begin
end;

liveness "traffic always drains" CHECK_PROGRESS = 0 | Finished();
