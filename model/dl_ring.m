-- Downlink ring protocol at two flows, four pages and a four-slot ring.

const
  FLOWS: 2;
  PAGES: 4;
  SLOTS: 4;
  SLOTS_PER_PAGE: 2;
  PAGE_SLOTS: 2;
  LAP: 8;
  MAX_LEAD: 3;

  -- Variants kept to replay the counterexamples that shaped the rules
  EARLY_FROM_PLAY: false;
  SWEEP_BEHIND_PLAY: false;

type
  flow_t: scalarset(FLOWS);
  page_t: scalarset(PAGES);
  slot_t: 0..SLOTS-1;
  pslot_t: 0..PAGE_SLOTS-1;
  half_t: 0..SLOTS_PER_PAGE-1;
  pos_t: 0..LAP-1;
  count_t: 0..PAGES;

  map_t: record
    valid: boolean;
    page: page_t;
  end;

  tag_t: record
    valid: boolean;
    flow: flow_t;
    pos: pos_t;
  end;

  parser_t: enum { PARSER_IDLE, PARSER_WRITTEN };
  lane_t: enum { LANE_IDLE, LANE_READING };

var
  free: array [page_t] of boolean;
  page_map: array [flow_t] of array [pslot_t] of map_t;
  valid_bit: array [flow_t] of array [slot_t] of boolean;
  page_data: array [page_t] of array [half_t] of tag_t;
  committed: array [flow_t] of array [slot_t] of tag_t;
  play: pos_t;
  release: pos_t;
  swept: pos_t;
  lane: array [flow_t] of lane_t;
  parser: parser_t;
  parser_flow: flow_t;
  parser_pos: pos_t;

-- POSITION ARITHMETIC
function ahead(a: pos_t; b: pos_t): pos_t;
begin
  return (a + LAP - b) % LAP;
end;

function before(a: pos_t; b: pos_t): boolean;
begin
  return ahead(a, b) >= LAP / 2;
end;

function slot_of(a: pos_t): slot_t;
begin
  return a % SLOTS;
end;

function pslot_of(a: pos_t): pslot_t;
begin
  return (a % SLOTS) / SLOTS_PER_PAGE;
end;

function half_of(a: pos_t): half_t;
begin
  return a % SLOTS_PER_PAGE;
end;

function page_start(a: pos_t): pos_t;
begin
  return (a + LAP - (a % SLOTS_PER_PAGE)) % LAP;
end;

function free_count(): count_t;
var n: count_t;
begin
  n := 0;
  for p: page_t do
    if free[p] then n := n + 1; endif;
  endfor;
  return n;
end;

function mapped_count(): count_t;
var n: count_t;
begin
  n := 0;
  for f: flow_t do
    for k: pslot_t do
      if page_map[f][k].valid then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

procedure free_pslot(f: flow_t; k: pslot_t);
begin
  if page_map[f][k].valid then
    for h: half_t do
      page_data[page_map[f][k].page][h].valid := false;
      undefine page_data[page_map[f][k].page][h].flow;
      undefine page_data[page_map[f][k].page][h].pos;
    endfor;
    free[page_map[f][k].page] := true;
    page_map[f][k].valid := false;
    undefine page_map[f][k].page;
  endif;
end;

-- Only the data of written and committed messages is tracked, so a swept
-- slot forgets its data in the page as well.
procedure clear_slot(f: flow_t; s: slot_t);
begin
  if page_map[f][s / SLOTS_PER_PAGE].valid then
    page_data[page_map[f][s / SLOTS_PER_PAGE].page][s % SLOTS_PER_PAGE].valid := false;
    undefine page_data[page_map[f][s / SLOTS_PER_PAGE].page][s % SLOTS_PER_PAGE].flow;
    undefine page_data[page_map[f][s / SLOTS_PER_PAGE].page][s % SLOTS_PER_PAGE].pos;
  endif;
  valid_bit[f][s] := false;
  committed[f][s].valid := false;
  undefine committed[f][s].flow;
  undefine committed[f][s].pos;
end;

procedure parser_to_idle();
begin
  parser := PARSER_IDLE;
  undefine parser_flow;
  undefine parser_pos;
end;

startstate
begin
  for p: page_t do
    free[p] := true;
    for h: half_t do
      page_data[p][h].valid := false;
      undefine page_data[p][h].flow;
      undefine page_data[p][h].pos;
    endfor;
  endfor;
  for f: flow_t do
    for k: pslot_t do
      page_map[f][k].valid := false;
      undefine page_map[f][k].page;
    endfor;
    for s: slot_t do
      clear_slot(f, s);
    endfor;
    lane[f] := LANE_IDLE;
  endfor;
  play := 0;
  release := 0;
  swept := 0;
  parser_to_idle();
end;

-- PARSER: CHECK AND WRITE
-- One message of flow f for BF a passes the parse checks and is written,
-- into page p when its page slot is not mapped yet. With no free page the
-- message is dropped, which leaves the state as it was.
ruleset f: flow_t; a: pos_t; p: page_t do
  rule "parser writes a message"
    parser = PARSER_IDLE
    & !before(a, play)
    & (EARLY_FROM_PLAY -> ahead(a, page_start(play)) < SLOTS)
    & (!EARLY_FROM_PLAY -> ahead(a, page_start(swept)) < SLOTS)
    & !valid_bit[f][slot_of(a)]
    & (page_map[f][pslot_of(a)].valid | free[p])
  ==>
  var k: pslot_t;
  begin
    k := pslot_of(a);
    if !page_map[f][k].valid then
      free[p] := false;
      page_map[f][k].valid := true;
      page_map[f][k].page := p;
    endif;
    page_data[page_map[f][k].page][half_of(a)].valid := true;
    page_data[page_map[f][k].page][half_of(a)].flow := f;
    page_data[page_map[f][k].page][half_of(a)].pos := a;
    parser := PARSER_WRITTEN;
    parser_flow := f;
    parser_pos := a;
  end;
endruleset;

-- PARSER: COMMIT OR DROP
rule "commit at the end of a good frame"
  parser = PARSER_WRITTEN
==>
begin
  if !before(parser_pos, play) & !valid_bit[parser_flow][slot_of(parser_pos)] then
    valid_bit[parser_flow][slot_of(parser_pos)] := true;
    committed[parser_flow][slot_of(parser_pos)].valid := true;
    committed[parser_flow][slot_of(parser_pos)].flow := parser_flow;
    committed[parser_flow][slot_of(parser_pos)].pos := parser_pos;
  endif;
  parser_to_idle();
end;

rule "bad frame leaves its rows unreferenced"
  parser = PARSER_WRITTEN
==>
begin
  parser_to_idle();
end;

-- PLAYOUT
-- Both flows sit on one port, so they share its play, release and swept
-- positions. Each flow has its own lane.
function lanes_idle(): boolean;
begin
  return forall f: flow_t do lane[f] = LANE_IDLE endforall;
end;

-- Positions wrap at two laps here, so a written message must commit or be
-- dropped before the playout is two BFs past it. The RTL compares positions
-- over 256 radio frames, where the commit delay is far shorter.
rule "playout begins a BF"
  lanes_idle()
  & ahead(play, swept) < MAX_LEAD
  & !(parser = PARSER_WRITTEN & ahead(play, parser_pos) = 2)
==>
begin
  for f: flow_t do
    if valid_bit[f][slot_of(play)] then
      assert committed[f][slot_of(play)].pos = play "valid bit of an older lap";
      lane[f] := LANE_READING;
    endif;
  endfor;
  play := (play + 1) % LAP;
  if lanes_idle() then
    release := play;
  endif;
end;

ruleset f: flow_t do
  rule "playout lane reads the BF"
    lane[f] = LANE_READING
  ==>
  var k: pslot_t;
      a: pos_t;
  begin
    a := (play + LAP - 1) % LAP;
    k := pslot_of(a);
    assert page_map[f][k].valid "read of an unmapped page under a valid bit";
    assert page_data[page_map[f][k].page][half_of(a)].valid
         & page_data[page_map[f][k].page][half_of(a)].flow = f
         & page_data[page_map[f][k].page][half_of(a)].pos = a
         "playout read another message's data";
    lane[f] := LANE_IDLE;
    if lanes_idle() then
      release := play;
    endif;
  end;
endruleset;

-- RELEASE SWEEP
rule "sweep frees what lies behind the release position"
  ahead(release, swept) > 0
==>
var limit: pos_t;
    a: pos_t;
begin
  if SWEEP_BEHIND_PLAY then
    limit := play;
  else
    limit := release;
  endif;
  a := swept;
  while a != limit do
    for f: flow_t do
      clear_slot(f, slot_of(a));
      if half_of(a) = SLOTS_PER_PAGE - 1 then
        free_pslot(f, pslot_of(a));
      endif;
    endfor;
    a := (a + 1) % LAP;
  endwhile;
  swept := limit;
end;

-- DOWNLINK RESET
rule "downlink reset"
  true
==>
begin
  for f: flow_t do
    for k: pslot_t do
      free_pslot(f, k);
    endfor;
    for s: slot_t do
      clear_slot(f, s);
    endfor;
    lane[f] := LANE_IDLE;
  endfor;
  release := play;
  parser_to_idle();
end;

-- INVARIANTS
invariant "free and mapped pages equal the pool"
  free_count() + mapped_count() = PAGES;

invariant "no page mapped twice or mapped and free"
  forall f: flow_t do forall k: pslot_t do
    page_map[f][k].valid ->
      (!free[page_map[f][k].page]
       & forall g: flow_t do forall j: pslot_t do
           (page_map[g][j].valid & (g != f | j != k)) -> page_map[g][j].page != page_map[f][k].page
         endforall endforall)
  endforall endforall;

invariant "a valid bit stands for data in a mapped page"
  forall f: flow_t do forall s: slot_t do
    valid_bit[f][s] ->
      (page_map[f][s / SLOTS_PER_PAGE].valid
       & page_data[page_map[f][s / SLOTS_PER_PAGE].page][s % SLOTS_PER_PAGE].valid
       & page_data[page_map[f][s / SLOTS_PER_PAGE].page][s % SLOTS_PER_PAGE].flow = f
       & page_data[page_map[f][s / SLOTS_PER_PAGE].page][s % SLOTS_PER_PAGE].pos = committed[f][s].pos)
  endforall endforall;

invariant "positions stay ordered"
  ahead(play, release) <= 1 & ahead(play, swept) <= MAX_LEAD;
