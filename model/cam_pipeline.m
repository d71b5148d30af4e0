-- RULE VARIANTS
-- All false is the architecture's rule set. Each true selects one older or naive rule.
const
  SCENARIO: 1;                       -- 1 merge, 2 forward, 3 ECC, 4 scrub, 5 reserved entries
  OLD_PICK: false;                   -- pick leaves the pick set only when placed
  OLD_FORWARD: false;                -- forwarded read does not hold its write entry
  OLD_MERGE: false;                  -- no merge-pending, merge into an entry picked this cycle
  NAIVE_MERGE_WAIT: false;           -- merge adds a wait on older queued reads
  OLD_FILL_ORDER: false;             -- data read may overtake its ECC-line read
  OLD_SCRUB_DROP: false;             -- drop window opens when the scrub read issues
  SHARED_RESERVE: false;             -- reserved entries shared by every internal request
  OLD_CHECK_UPDATE: false;           -- a write's check bytes enter the cache when it is placed

-- SIZES
const
  NUM_REQS: 4;
  NUM_LINES: 2;                      -- data lines 0 and 1
  NUM_ADDRS: 5;                      -- 2 and 3 hold their check bytes, 4 is another ECC line
  OTHER_ECC: 4;
  NUM_BEATS: 2;
  RD_NORMAL: 2;
  RD_SLOTS: 4;                       -- slot 2 reserved, slot 3 reserved for ECC-line reads
  WR_NORMAL: 2;
  WR_SLOTS: 4;                       -- slot 2 reserved, slot 3 reserved for check-byte write-backs
  PHY_DEPTH: 4;
  MAX_COMMITS: 4;

type
  req_t: 0..NUM_REQS-1;
  line_t: 0..NUM_LINES-1;
  addr_t: 0..NUM_ADDRS-1;
  beat_t: 0..NUM_BEATS-1;
  rd_slot_t: 0..RD_SLOTS-1;
  wr_slot_t: 0..WR_SLOTS-1;
  phy_index_t: 0..PHY_DEPTH-1;
  commit_t: 0..MAX_COMMITS;

  req_kind_t: enum { RQ_NONE, RQ_READ, RQ_WRITE, RQ_SCRUB };
  fill_t: enum { B_NONE, B_PART, B_FULL };
  read_kind_t: enum { RK_AXI, RK_RMW, RK_SCRUB, RK_FILL, RK_UPDATE };
  read_state_t: enum { RS_QUEUED, RS_PICKED, RS_FORWARD };
  write_kind_t: enum { WK_AXI, WK_SCRUB, WK_CHECK };
  write_state_t: enum { WS_QUEUED, WS_PICKED };
  rmw_t: enum { RMW_NONE, RMW_WANT, RMW_BUSY };
  fill_state_t: enum { FILL_NONE, FILL_WANT, FILL_QUEUED, FILL_FLIGHT };
  scrub_state_t: enum { SC_IDLE, SC_WANT, SC_QUEUED, SC_FLIGHT, SC_WRITEBACK, SC_DONE };

  -- a word holds the set of writes whose bytes it carries since the last full overwrite
  word_t: record
    has: array [req_t] of boolean;
    bad: boolean;                    -- uncorrectable in DRAM, or poisoned in a dp slot
  end;
  line_data_t: array [beat_t] of word_t;

  read_entry_t: record
    valid: boolean;
    kind: read_kind_t;
    addr: addr_t;
    req: req_t;
    owner: wr_slot_t;
    state: read_state_t;
    source: wr_slot_t;               -- forward source or partial-hit wait
    beats_out: 0..NUM_BEATS;
    min_commit: commit_t;
    max_commit: commit_t;
  end;

  write_entry_t: record
    valid: boolean;
    kind: write_kind_t;
    addr: addr_t;
    mask: array [beat_t] of fill_t;
    data: line_data_t;               -- dp slot
    state: write_state_t;
    merge_pending: boolean;
    landing: req_t;                  -- write whose beats reach the dp slot next cycle
    holds: 0..RD_SLOTS;
    after_read: array [rd_slot_t] of boolean;
    rmw: rmw_t;
  end;

  -- RK_UPDATE marks a write's check bytes waiting behind older reads of the line
  phy_entry_t: record
    kind: read_kind_t;
    addr: addr_t;
    written: array [beat_t] of boolean;
    req: req_t;
    owner: wr_slot_t;
    data: line_data_t;
    min_commit: commit_t;
    max_commit: commit_t;
  end;

var
  rd: array [rd_slot_t] of read_entry_t;
  wr: array [wr_slot_t] of write_entry_t;
  phy: array [phy_index_t] of phy_entry_t;
  phy_count: 0..PHY_DEPTH;
  memory: array [addr_t] of line_data_t;

  -- check-byte cache, one entry
  cache_tag: addr_t;
  cache_valid: array [beat_t] of boolean;
  cache_dirty: array [beat_t] of boolean;
  cache_check: array [beat_t] of word_t;
  writeback_want: boolean;
  fill_state: array [line_t] of fill_state_t;

  scrub_state: array [line_t] of scrub_state_t;
  scrub_dirty: array [line_t] of boolean;
  scrub_data: array [line_t] of line_data_t;

  -- requests and responses
  arrived: array [req_t] of boolean;
  beats_returned: array [req_t] of 0..NUM_BEATS;
  b_sent: array [req_t] of boolean;
  b_entry: array [req_t] of wr_slot_t;
  taint: array [req_t] of array [beat_t] of boolean;
  b_expect_error: array [req_t] of boolean;
  quiet: boolean;

  -- ghost history of every data line in commit order
  commits: array [line_t] of commit_t;
  image: array [line_t] of array [commit_t] of line_data_t;

-- SCENARIOS

function ecc_on(): boolean;
begin
  return SCENARIO >= 3;
end;

function req_kind(q: req_t): req_kind_t;
begin
  switch SCENARIO
  case 1:
    if q = 1 | q = 3 then return RQ_READ; endif;
    return RQ_WRITE;
  case 2:
    if q = 1 | q = 3 then return RQ_READ; endif;
    return RQ_WRITE;
  case 3:
    if q = 1 then return RQ_READ; endif;
    return RQ_WRITE;
  case 4:
    if q = 0 then return RQ_SCRUB; endif;
    if q = 1 then return RQ_WRITE; endif;
    if q = 2 then return RQ_READ; endif;
    return RQ_NONE;
  else
    if q < 2 then return RQ_WRITE; endif;
    return RQ_SCRUB;
  endswitch;
end;

function req_line(q: req_t): line_t;
begin
  if SCENARIO = 2 & q >= 2 then return 1; endif;
  if SCENARIO = 5 & (q = 1 | q = 3) then return 1; endif;
  return 0;
end;

function req_beat(q: req_t; b: beat_t): fill_t;
begin
  switch SCENARIO
  case 1:
    if q = 0 then
      if b = 0 then return B_FULL; else return B_NONE; endif;
    endif;
    if q = 2 then
      if b = 1 then return B_FULL; else return B_NONE; endif;
    endif;
    return B_NONE;
  case 3:
    if q = 0 then
      if b = 0 then return B_PART; else return B_FULL; endif;
    endif;
    if q = 2 then
      if b = 0 then return B_PART; else return B_NONE; endif;
    endif;
    if q = 3 then
      if b = 0 then return B_FULL; else return B_NONE; endif;
    endif;
    return B_NONE;
  case 5:
    if b = 0 then return B_PART; else return B_NONE; endif;
  else
    return B_FULL;
  endswitch;
end;

-- a request that must arrive before q, or q itself
function req_after(q: req_t): req_t;
begin
  switch SCENARIO
  case 2:
    if q = 1 | q = 3 then return q - 1; endif;
    return q;
  case 3:
    return 0;
  else
    return q;
  endswitch;
end;

-- HELPERS

function check_addr(l: line_t): addr_t;
begin
  return l + 2;
end;

function is_data_read(k: read_kind_t): boolean;
begin
  return k != RK_FILL & k != RK_UPDATE;
end;

function same_word(x: word_t; y: word_t): boolean;
begin
  return x.bad = y.bad & forall q: req_t do x.has[q] = y.has[q] endforall;
end;

-- word after write q stored its bytes
function apply_word(w: word_t; q: req_t; f: fill_t): word_t;
var result: word_t;
begin
  result := w;
  if f = B_FULL then
    for p: req_t do result.has[p] := (p = q); endfor;
    result.bad := false;
  elsif f = B_PART then
    result.has[q] := true;
  endif;
  return result;
end;

function legal_beat(l: line_t; min_commit: commit_t; max_commit: commit_t; b: beat_t; w: word_t): boolean;
begin
  return exists k: commit_t do
    k >= min_commit & k <= max_commit & same_word(image[l][k][b], w)
  endexists;
end;

function unissued_write(a: addr_t; picked_now: wr_slot_t): boolean;
begin
  return exists w: wr_slot_t do
    wr[w].valid & wr[w].addr = a & wr[w].state = WS_QUEUED
    & (OLD_MERGE | isundefined(picked_now) | w != picked_now)
  endexists;
end;

function unissued_write_slot(a: addr_t; picked_now: wr_slot_t): wr_slot_t;
begin
  for w: wr_slot_t do
    if wr[w].valid & wr[w].addr = a & wr[w].state = WS_QUEUED
       & (OLD_MERGE | isundefined(picked_now) | w != picked_now) then
      return w;
    endif;
  endfor;
  error "no unissued write";
end;

function read_slot_free(k: read_kind_t): boolean;
begin
  switch k
  case RK_AXI:
    return exists r: rd_slot_t do r < RD_NORMAL & !rd[r].valid endexists;
  case RK_FILL:
    return exists r: rd_slot_t do r >= RD_NORMAL & !rd[r].valid endexists;
  else
    return exists r: rd_slot_t do
      r >= RD_NORMAL & (r < RD_SLOTS - 1 | SHARED_RESERVE) & !rd[r].valid
    endexists;
  endswitch;
end;

function read_slot(k: read_kind_t): rd_slot_t;
begin
  for r: rd_slot_t do
    if !rd[r].valid then
      switch k
      case RK_AXI:
        if r < RD_NORMAL then return r; endif;
      case RK_FILL:
        if r >= RD_NORMAL then return r; endif;
      else
        if r >= RD_NORMAL & (r < RD_SLOTS - 1 | SHARED_RESERVE) then return r; endif;
      endswitch;
    endif;
  endfor;
  error "no read entry";
end;

function write_slot_free(k: write_kind_t): boolean;
begin
  switch k
  case WK_AXI:
    return exists w: wr_slot_t do w < WR_NORMAL & !wr[w].valid endexists;
  case WK_CHECK:
    return exists w: wr_slot_t do w >= WR_NORMAL & !wr[w].valid endexists;
  else
    return exists w: wr_slot_t do
      w >= WR_NORMAL & (w < WR_SLOTS - 1 | SHARED_RESERVE) & !wr[w].valid
    endexists;
  endswitch;
end;

function write_slot(k: write_kind_t): wr_slot_t;
begin
  for w: wr_slot_t do
    if !wr[w].valid then
      switch k
      case WK_AXI:
        if w < WR_NORMAL then return w; endif;
      case WK_CHECK:
        if w >= WR_NORMAL then return w; endif;
      else
        if w >= WR_NORMAL & (w < WR_SLOTS - 1 | SHARED_RESERVE) then return w; endif;
      endswitch;
    endif;
  endfor;
  error "no write entry";
end;

function cache_holds(l: line_t): boolean;
begin
  return cache_tag = check_addr(l) & forall b: beat_t do cache_valid[b] endforall;
end;

function read_in_flight(a: addr_t): boolean;
begin
  return exists i: phy_index_t do
    i < phy_count & phy[i].addr = a & phy[i].kind != RK_FILL
  endexists;
end;

-- PICK ELIGIBILITY

function read_pickable(r: rd_slot_t): boolean;
begin
  -- room for this pick and the one being placed
  if !rd[r].valid | phy_count >= PHY_DEPTH - 1 then return false; endif;
  if !(rd[r].state = RS_QUEUED | (OLD_PICK & rd[r].state = RS_PICKED)) then return false; endif;
  if !isundefined(rd[r].source) then return false; endif;
  if ecc_on() & is_data_read(rd[r].kind) & !OLD_FILL_ORDER then
    if fill_state[rd[r].addr] = FILL_WANT | fill_state[rd[r].addr] = FILL_QUEUED then
      return false;
    endif;
  endif;
  return true;
end;

function write_pickable(w: wr_slot_t): boolean;
begin
  if !wr[w].valid then return false; endif;
  if !(wr[w].state = WS_QUEUED | (OLD_PICK & wr[w].state = WS_PICKED)) then return false; endif;
  if (wr[w].merge_pending & !OLD_MERGE) | wr[w].holds > 0 | wr[w].rmw != RMW_NONE then
    return false;
  endif;
  if exists r: rd_slot_t do wr[w].after_read[r] endexists then return false; endif;

  if ecc_on() & wr[w].kind != WK_CHECK then
    if cache_tag != check_addr(wr[w].addr) | phy_count >= PHY_DEPTH - 1 then
      return false;
    endif;
  endif;
  return true;
end;

-- INTERNAL REQUESTS, highest priority first

function internal_kind(): 0..5;
begin
  if writeback_want & write_slot_free(WK_CHECK) then return 1; endif;
  if exists l: line_t do fill_state[l] = FILL_WANT & cache_tag = check_addr(l) endexists
     & read_slot_free(RK_FILL) then
    return 2;
  endif;
  if exists w: wr_slot_t do wr[w].valid & wr[w].rmw = RMW_WANT endexists
     & read_slot_free(RK_RMW) then
    return 3;
  endif;
  if exists l: line_t do scrub_state[l] = SC_WRITEBACK endexists
     & write_slot_free(WK_SCRUB) then
    return 4;
  endif;
  if exists l: line_t do scrub_state[l] = SC_WANT endexists & read_slot_free(RK_SCRUB) then
    return 5;
  endif;
  return 0;
end;

function request_ready(q: req_t): boolean;
begin
  if req_kind(q) = RQ_NONE | arrived[q] | !arrived[req_after(q)] & req_after(q) != q then
    return false;
  endif;
  switch req_kind(q)
  case RQ_READ: return internal_kind() = 0 & read_slot_free(RK_AXI);
  case RQ_WRITE: return internal_kind() = 0 & write_slot_free(WK_AXI);
  else return true;
  endswitch;
end;

-- RESPONSES

procedure send_b(q: req_t; error_bit: boolean);
begin
  assert !b_sent[q] "second B for one write";
  if error_bit != b_expect_error[q] then
    error "B response does not match the write's data";
  endif;
  b_sent[q] := true;
  undefine b_entry[q];
  undefine taint[q];
end;

procedure return_beat(q: req_t; l: line_t; min_commit: commit_t; max_commit: commit_t; b: beat_t; w: word_t);
begin
  assert beats_returned[q] = b "read beat twice or out of order";
  if !legal_beat(l, min_commit, max_commit, b, w) then
    error "read beat the ordering rules do not allow";
  endif;
  beats_returned[q] := beats_returned[q] + 1;
end;

-- decoded word of a data read, checked against its check bytes
function decode(l: line_t; b: beat_t; w: word_t): word_t;
var result: word_t;
begin
  result := w;
  if ecc_on() then
    if cache_tag != check_addr(l) | !cache_valid[b] then
      error "data decoded without its check bytes";
    endif;
    if !w.bad & !same_word(cache_check[b], w) then
      error "check bytes do not match the data";
    endif;
  endif;
  return result;
end;

-- CAM UPDATES

procedure release_read(r: rd_slot_t);
begin
  undefine rd[r];
  rd[r].valid := false;
  for w: wr_slot_t do
    if wr[w].valid then wr[w].after_read[r] := false; endif;
  endfor;
end;

procedure new_write(w: wr_slot_t; k: write_kind_t; a: addr_t);
begin
  wr[w].valid := true;
  wr[w].kind := k;
  wr[w].addr := a;
  wr[w].state := WS_QUEUED;
  wr[w].merge_pending := false;
  undefine wr[w].landing;
  wr[w].holds := 0;
  wr[w].rmw := RMW_NONE;
  for b: beat_t do
    wr[w].mask[b] := B_NONE;
    for q: req_t do wr[w].data[b].has[q] := false; endfor;
    wr[w].data[b].bad := false;
  endfor;
  for r: rd_slot_t do
    wr[w].after_read[r] := rd[r].valid & rd[r].addr = a & rd[r].state != RS_PICKED;
  endfor;
end;

procedure scrub_window(a: addr_t);
begin
  if a < NUM_LINES then
    if scrub_state[a] = SC_FLIGHT | scrub_state[a] = SC_WRITEBACK
       | (!OLD_SCRUB_DROP & scrub_state[a] = SC_QUEUED) then
      scrub_dirty[a] := true;
    endif;
  endif;
end;

procedure insert_write(q: req_t; picked_now: wr_slot_t);
var l: line_t;
    w: wr_slot_t;
    merged: boolean;
    wait_rmw: boolean;
    before: line_data_t;
begin
  l := req_line(q);
  merged := unissued_write(l, picked_now);
  if merged then
    w := unissued_write_slot(l, picked_now);
    wr[w].merge_pending := true;
    wr[w].landing := q;
    if NAIVE_MERGE_WAIT then
      for r: rd_slot_t do
        if rd[r].valid & rd[r].addr = l & rd[r].state != RS_PICKED then
          wr[w].after_read[r] := true;
        endif;
      endfor;
    endif;
  else
    w := write_slot(WK_AXI);
    new_write(w, WK_AXI, l);
    for b: beat_t do
      if req_beat(q, b) != B_NONE then
        for p: req_t do wr[w].data[b].has[p] := (p = q); endfor;
        wr[w].data[b].bad := false;
      endif;
    endfor;
  endif;

  -- byte mask and RMW bookkeeping
  wait_rmw := false;
  undefine taint[q];
  for b: beat_t do
    taint[q][b] := false;
    if req_beat(q, b) = B_FULL then
      wr[w].mask[b] := B_FULL;
    elsif req_beat(q, b) = B_PART then
      if wr[w].mask[b] = B_NONE | wr[w].mask[b] = B_PART then
        wr[w].mask[b] := B_PART;
        taint[q][b] := true;
        wait_rmw := true;
      endif;
    endif;
  endfor;
  if ecc_on() & wait_rmw & wr[w].rmw = RMW_NONE then
    wr[w].rmw := RMW_WANT;
  endif;

  -- commit
  before := image[l][commits[l]];
  b_expect_error[q] := exists b: beat_t do req_beat(q, b) = B_PART & before[b].bad endexists;
  commits[l] := commits[l] + 1;
  for b: beat_t do
    image[l][commits[l]][b] := apply_word(before[b], q, req_beat(q, b));
  endfor;
  for r: rd_slot_t do
    if rd[r].valid & rd[r].kind = RK_AXI & !isundefined(rd[r].source) then
      if rd[r].source = w then rd[r].max_commit := commits[l]; endif;
    endif;
  endfor;
  scrub_window(l);

  if ecc_on() & wait_rmw then
    b_entry[q] := w;
  else
    send_b(q, exists b: beat_t do req_beat(q, b) = B_PART & wr[w].data[b].bad endexists);
  endif;
end;

procedure insert_read(k: read_kind_t; a: addr_t; q: req_t; owner: wr_slot_t; picked_now: wr_slot_t);
var r: rd_slot_t;
    w: wr_slot_t;
begin
  r := read_slot(k);
  rd[r].valid := true;
  rd[r].kind := k;
  rd[r].addr := a;
  rd[r].state := RS_QUEUED;
  rd[r].beats_out := 0;
  undefine rd[r].req;
  undefine rd[r].owner;
  undefine rd[r].source;
  undefine rd[r].min_commit;
  undefine rd[r].max_commit;

  if k = RK_AXI then
    rd[r].req := q;
    rd[r].min_commit := commits[a];
    rd[r].max_commit := commits[a];
  endif;
  if k = RK_RMW then
    rd[r].owner := owner;
  endif;

  -- hazard compare, the RMW read goes under its own write
  if k != RK_RMW & unissued_write(a, picked_now) then
    w := unissued_write_slot(a, picked_now);
    rd[r].source := w;
    if k = RK_AXI & forall b: beat_t do wr[w].mask[b] = B_FULL endforall then
      rd[r].state := RS_FORWARD;
      if !OLD_FORWARD then wr[w].holds := wr[w].holds + 1; endif;
    endif;
  endif;

  -- check bytes
  if ecc_on() & is_data_read(k) then
    if !cache_holds(a) & fill_state[a] = FILL_NONE then
      fill_state[a] := FILL_WANT;
    endif;
  endif;
end;

procedure insert_internal(kind: 0..5; picked_now: wr_slot_t);
var w: wr_slot_t;
    a: addr_t;
begin
  switch kind
  case 1:
    -- check-byte write-back of the dirty bytes
    a := cache_tag;
    if unissued_write(a, picked_now) then
      w := unissued_write_slot(a, picked_now);
    else
      w := write_slot(WK_CHECK);
      new_write(w, WK_CHECK, a);
    endif;
    for b: beat_t do
      if cache_dirty[b] then
        wr[w].mask[b] := B_FULL;
        wr[w].data[b] := cache_check[b];
      endif;
      cache_dirty[b] := false;
    endfor;
    writeback_want := false;

  case 2:
    for l: line_t do
      if fill_state[l] = FILL_WANT & cache_tag = check_addr(l) then
        insert_read(RK_FILL, check_addr(l), 0, 0, picked_now);
        fill_state[l] := FILL_QUEUED;
        return;
      endif;
    endfor;

  case 3:
    for v: wr_slot_t do
      if wr[v].valid & wr[v].rmw = RMW_WANT then
        insert_read(RK_RMW, wr[v].addr, 0, v, picked_now);
        wr[v].rmw := RMW_BUSY;
        return;
      endif;
    endfor;

  case 4:
    for l: line_t do
      if scrub_state[l] = SC_WRITEBACK then
        if !scrub_dirty[l] then
          if unissued_write(l, picked_now) then
            w := unissued_write_slot(l, picked_now);
          else
            w := write_slot(WK_SCRUB);
            new_write(w, WK_SCRUB, l);
          endif;
          for b: beat_t do
            wr[w].mask[b] := B_FULL;
            wr[w].data[b] := scrub_data[l][b];
          endfor;
        endif;
        scrub_state[l] := SC_DONE;
        undefine scrub_data[l];
        return;
      endif;
    endfor;

  case 5:
    for l: line_t do
      if scrub_state[l] = SC_WANT then
        insert_read(RK_SCRUB, l, 0, 0, picked_now);
        scrub_state[l] := SC_QUEUED;
        scrub_dirty[l] := false;
        return;
      endif;
    endfor;
  endswitch;
end;

-- PLACEMENT

procedure place_read(r: rd_slot_t);
begin
  phy[phy_count].kind := rd[r].kind;
  phy[phy_count].addr := rd[r].addr;
  undefine phy[phy_count].req;
  undefine phy[phy_count].owner;
  if rd[r].kind = RK_AXI then phy[phy_count].req := rd[r].req; endif;
  if rd[r].kind = RK_RMW then phy[phy_count].owner := rd[r].owner; endif;
  phy[phy_count].data := memory[rd[r].addr];
  undefine phy[phy_count].written;
  undefine phy[phy_count].min_commit;
  undefine phy[phy_count].max_commit;
  if rd[r].kind = RK_AXI then
    phy[phy_count].min_commit := rd[r].min_commit;
    phy[phy_count].max_commit := rd[r].max_commit;
  endif;
  phy_count := phy_count + 1;

  if rd[r].kind = RK_FILL then
    fill_state[rd[r].addr - 2] := FILL_FLIGHT;
  endif;
  if rd[r].kind = RK_SCRUB then
    scrub_state[rd[r].addr] := SC_FLIGHT;
    if OLD_SCRUB_DROP then scrub_dirty[rd[r].addr] := false; endif;
  endif;
  release_read(r);
end;

procedure update_check(written: array [beat_t] of boolean; data: line_data_t);
begin
  for b: beat_t do
    if written[b] then
      cache_check[b] := data[b];
      cache_check[b].bad := false;
      cache_valid[b] := true;
      cache_dirty[b] := true;
    endif;
  endfor;
end;

procedure place_write(w: wr_slot_t; data: line_data_t);
var written: array [beat_t] of boolean;
begin
  for b: beat_t do
    written[b] := wr[w].mask[b] = B_FULL;
    if written[b] then
      memory[wr[w].addr][b] := data[b];
    else
      assert wr[w].mask[b] = B_NONE "partial word written without RMW";
    endif;
  endfor;

  -- new check bytes wait until older reads of the line have been decoded
  if ecc_on() & wr[w].kind != WK_CHECK then
    if OLD_CHECK_UPDATE | !read_in_flight(wr[w].addr) then
      update_check(written, data);
    else
      phy[phy_count].kind := RK_UPDATE;
      phy[phy_count].addr := wr[w].addr;
      phy[phy_count].written := written;
      phy[phy_count].data := data;
      undefine phy[phy_count].req;
      undefine phy[phy_count].owner;
      undefine phy[phy_count].min_commit;
      undefine phy[phy_count].max_commit;
      phy_count := phy_count + 1;
    endif;
  endif;

  for r: rd_slot_t do
    if rd[r].valid & !isundefined(rd[r].source) then
      if rd[r].source = w then
        if rd[r].state = RS_FORWARD then
          assert OLD_FORWARD "forward source issued";
        else
          undefine rd[r].source;
        endif;
      endif;
    endif;
  endfor;
  undefine wr[w];
  wr[w].valid := false;
end;

-- PHY RETURN

procedure phy_return();
var e: phy_entry_t;
    word: word_t;
    w: wr_slot_t;
    any_bad: boolean;
begin
  e := phy[0];
  for i: phy_index_t do
    if i + 1 < phy_count then phy[i] := phy[i + 1]; endif;
  endfor;
  undefine phy[phy_count - 1];
  phy_count := phy_count - 1;

  switch e.kind
  case RK_UPDATE:
    assert cache_tag = check_addr(e.addr) "check bytes of an evicted line";
    update_check(e.written, e.data);

  case RK_FILL:
    -- a fill only writes bytes that are not valid yet
    if cache_tag = e.addr then
      for b: beat_t do
        if !cache_valid[b] then
          cache_check[b] := e.data[b];
          cache_valid[b] := true;
        endif;
      endfor;
    endif;
    fill_state[e.addr - 2] := FILL_NONE;

  case RK_AXI:
    for b: beat_t do
      word := decode(e.addr, b, e.data[b]);
      return_beat(e.req, e.addr, e.min_commit, e.max_commit, b, word);
    endfor;

  case RK_RMW:
    w := e.owner;
    assert wr[w].valid & wr[w].rmw = RMW_BUSY "RMW data without its write";
    for b: beat_t do
      word := decode(e.addr, b, e.data[b]);
      if wr[w].mask[b] = B_PART then
        wr[w].data[b].bad := word.bad;
        for p: req_t do
          wr[w].data[b].has[p] := wr[w].data[b].has[p] | word.has[p];
        endfor;
        wr[w].mask[b] := B_FULL;
      endif;
    endfor;
    wr[w].rmw := RMW_NONE;
    for q: req_t do
      if !isundefined(b_entry[q]) then
        if b_entry[q] = w then
          send_b(q, exists b: beat_t do taint[q][b] & e.data[b].bad endexists);
        endif;
      endif;
    endfor;

  case RK_SCRUB:
    any_bad := false;
    for b: beat_t do
      word := decode(e.addr, b, e.data[b]);
      any_bad := any_bad | word.bad;
    endfor;
    if any_bad then
      scrub_state[e.addr] := SC_DONE;
    else
      scrub_data[e.addr] := e.data;
      scrub_state[e.addr] := SC_WRITEBACK;
    endif;
  endswitch;
end;

-- CHECK-BYTE CACHE ALLOCATION

function cache_pinned(): boolean;
var l: line_t;
begin
  if cache_tag = OTHER_ECC then return false; endif;
  l := cache_tag - 2;
  return fill_state[l] = FILL_QUEUED | fill_state[l] = FILL_FLIGHT
    | read_in_flight(l)
    | (exists r: rd_slot_t do rd[r].valid & rd[r].addr = l & is_data_read(rd[r].kind) endexists)
    | exists w: wr_slot_t do
        wr[w].valid & wr[w].addr = l & wr[w].kind != WK_CHECK & wr[w].rmw = RMW_NONE
      endexists;
end;

procedure allocate();
begin
  if writeback_want | cache_pinned() then return; endif;
  for l: line_t do
    if cache_tag != check_addr(l)
       & (fill_state[l] = FILL_WANT
          | exists w: wr_slot_t do
              wr[w].valid & wr[w].addr = l & wr[w].kind != WK_CHECK & wr[w].rmw = RMW_NONE
            endexists) then
      if exists b: beat_t do cache_dirty[b] endexists then
        writeback_want := true;
      else
        cache_tag := check_addr(l);
        for b: beat_t do
          cache_valid[b] := false;
          undefine cache_check[b];
        endfor;
      endif;
      return;
    endif;
  endfor;
end;

-- CLOCK

-- arrival: request q presented at the insert stage, NUM_REQS for none
-- pick: read slot, RD_SLOTS + write slot, or RD_SLOTS + WR_SLOTS for none
ruleset arrival: 0..NUM_REQS; pick: 0..RD_SLOTS + WR_SLOTS; returns: boolean do
  rule "clock"
    (arrival = NUM_REQS | request_ready(arrival))
    & (pick = RD_SLOTS + WR_SLOTS
       | (pick < RD_SLOTS & read_pickable(pick))
       | (pick >= RD_SLOTS & pick < RD_SLOTS + WR_SLOTS & write_pickable(pick - RD_SLOTS)))
    & (!returns | phy_count > 0)
  ==>
  var placing_read: rd_slot_t;
      placing_write: wr_slot_t;
      placing_data: line_data_t;
      picked_write: wr_slot_t;
      internal: 0..5;
      forwarded: boolean;
      source: wr_slot_t;
      word: word_t;
  begin
    -- placement of the previous pick, reading the dp slot before any merge lands
    undefine placing_read;
    undefine placing_write;
    undefine placing_data;
    for r: rd_slot_t do
      if rd[r].valid & rd[r].state = RS_PICKED then placing_read := r; endif;
    endfor;
    for w: wr_slot_t do
      if wr[w].valid & wr[w].state = WS_PICKED then
        if wr[w].merge_pending then error "write placed before its merged beats landed"; endif;
        placing_write := w;
        placing_data := wr[w].data;
      endif;
    endfor;

    -- merged beats land
    for w: wr_slot_t do
      if wr[w].valid & wr[w].merge_pending then
        for b: beat_t do
          wr[w].data[b] := apply_word(wr[w].data[b], wr[w].landing, req_beat(wr[w].landing, b));
        endfor;
        wr[w].merge_pending := false;
        undefine wr[w].landing;
      endif;
    endfor;

    -- insert compare sees this cycle's pick as issued
    undefine picked_write;
    if pick >= RD_SLOTS & pick < RD_SLOTS + WR_SLOTS then
      picked_write := pick - RD_SLOTS;
    endif;
    internal := internal_kind();
    if internal != 0 then
      insert_internal(internal, picked_write);
    endif;
    if arrival != NUM_REQS then
      arrived[arrival] := true;
      switch req_kind(arrival)
      case RQ_READ:
        insert_read(RK_AXI, req_line(arrival), arrival, 0, picked_write);
      case RQ_WRITE:
        insert_write(arrival, picked_write);
      case RQ_SCRUB:
        scrub_state[req_line(arrival)] := SC_WANT;
      endswitch;
    endif;

    -- pick counts as issued
    if pick < RD_SLOTS then
      if rd[pick].state = RS_PICKED then error "read picked twice"; endif;
      rd[pick].state := RS_PICKED;
    elsif pick < RD_SLOTS + WR_SLOTS then
      if wr[pick - RD_SLOTS].state = WS_PICKED then error "write picked twice"; endif;
      wr[pick - RD_SLOTS].state := WS_PICKED;
    endif;

    if !isundefined(placing_read) then place_read(placing_read); endif;
    if !isundefined(placing_write) then place_write(placing_write, placing_data); endif;

    -- PHY data has the return path, forwarded beats take free cycles
    if returns then
      phy_return();
    else
      forwarded := false;
      for r: rd_slot_t do
        if !forwarded & rd[r].valid & rd[r].state = RS_FORWARD then
          forwarded := true;
          source := rd[r].source;
          if !wr[source].valid | wr[source].addr != rd[r].addr then
            error "forwarded from a freed or reused write entry";
          endif;
          word := wr[source].data[rd[r].beats_out];
          return_beat(rd[r].req, rd[r].addr, rd[r].min_commit, rd[r].max_commit, rd[r].beats_out, word);
          rd[r].beats_out := rd[r].beats_out + 1;
          if rd[r].beats_out = NUM_BEATS then
            if !OLD_FORWARD then wr[source].holds := wr[source].holds - 1; endif;
            release_read(r);
          endif;
        endif;
      endfor;
    endif;

    if ecc_on() then allocate(); endif;
  end;
end;

-- QUIESCENCE

function all_done(): boolean;
begin
  return phy_count = 0
    & (forall r: rd_slot_t do !rd[r].valid endforall)
    & (forall w: wr_slot_t do !wr[w].valid endforall)
    & !writeback_want
    & (forall l: line_t do scrub_state[l] = SC_IDLE | scrub_state[l] = SC_DONE endforall)
    & forall q: req_t do
        req_kind(q) = RQ_NONE
        | (arrived[q]
           & (req_kind(q) != RQ_READ | beats_returned[q] = NUM_BEATS)
           & (req_kind(q) != RQ_WRITE | b_sent[q]))
      endforall;
end;

-- A finished run toggles one flag so that stuttering deadlock detection only flags unfinished states.
rule "finished"
  all_done()
==>
begin
  quiet := !quiet;
end;

-- START

startstate
begin
  undefine rd;
  undefine wr;
  undefine phy;
  for r: rd_slot_t do rd[r].valid := false; endfor;
  for w: wr_slot_t do wr[w].valid := false; endfor;
  phy_count := 0;

  for a: addr_t do
    for b: beat_t do
      for q: req_t do memory[a][b].has[q] := false; endfor;
      memory[a][b].bad := false;
    endfor;
  endfor;
  if SCENARIO = 3 then memory[0][0].bad := true; endif;

  -- scenario 4 starts with line 0's check bytes cached, scenario 5 with a dirty foreign line
  undefine cache_check;
  for b: beat_t do
    cache_valid[b] := false;
    cache_dirty[b] := false;
  endfor;
  cache_tag := OTHER_ECC;
  if SCENARIO = 4 then
    cache_tag := check_addr(0);
    for b: beat_t do
      cache_valid[b] := true;
      cache_check[b] := memory[0][b];
    endfor;
  endif;
  if SCENARIO = 5 then
    for b: beat_t do
      cache_valid[b] := true;
      cache_dirty[b] := true;
      cache_check[b] := memory[OTHER_ECC][b];
    endfor;
  endif;
  writeback_want := false;

  undefine scrub_data;
  for l: line_t do
    fill_state[l] := FILL_NONE;
    scrub_state[l] := SC_IDLE;
    scrub_dirty[l] := false;
    commits[l] := 0;
    undefine image[l];
    image[l][0] := memory[l];
  endfor;

  undefine b_entry;
  undefine taint;
  undefine b_expect_error;
  for q: req_t do
    arrived[q] := false;
    beats_returned[q] := 0;
    b_sent[q] := false;
  endfor;
  quiet := false;
end;

-- PROPERTIES

invariant "every write reaches memory in commit order"
  all_done() ->
  forall l: line_t do
    forall b: beat_t do same_word(memory[l][b], image[l][commits[l]][b]) endforall
  endforall;

invariant "check bytes match the data"
  all_done() & ecc_on() ->
  forall l: line_t do
    forall b: beat_t do
      memory[l][b].bad
      | (cache_tag = check_addr(l) & cache_valid[b] & same_word(cache_check[b], memory[l][b]))
      | ((cache_tag != check_addr(l) | !cache_valid[b])
         & forall q: req_t do memory[check_addr(l)][b].has[q] = memory[l][b].has[q] endforall)
    endforall
  endforall;

-- COVERAGE
cover "merge into an entry a read waits on"
  SCENARIO != 1
  | exists r: rd_slot_t do exists w: wr_slot_t do
      rd[r].valid & !isundefined(rd[r].source) & wr[w].valid & wr[w].merge_pending & rd[r].source = w
    endexists endexists;

cover "forwarded beat waits for a PHY return"
  SCENARIO != 2
  | (phy_count > 0 & exists r: rd_slot_t do rd[r].valid & rd[r].state = RS_FORWARD endexists);

cover "poisoned word in a forward source"
  SCENARIO != 3
  | exists r: rd_slot_t do
      rd[r].valid & rd[r].state = RS_FORWARD & wr[rd[r].source].data[0].bad
    endexists;

cover "partial merge over a poisoned word"
  SCENARIO != 3 | (b_sent[2] & b_expect_error[2]);

cover "full overwrite clears the poison"
  SCENARIO != 3 | (all_done() & !memory[0][0].bad);

cover "scrub write-back dropped"
  SCENARIO != 4 | (scrub_state[0] = SC_DONE & scrub_dirty[0]);

cover "scrub write-back inserted"
  SCENARIO != 4 | exists w: wr_slot_t do wr[w].valid & wr[w].kind = WK_SCRUB endexists;

cover "RMW read waits for its fill"
  SCENARIO != 5
  | exists r: rd_slot_t do rd[r].valid & rd[r].kind = RK_RMW & fill_state[rd[r].addr] = FILL_WANT endexists;

cover "check-byte write-back queued"
  SCENARIO != 5 | exists w: wr_slot_t do wr[w].valid & wr[w].kind = WK_CHECK endexists;

cover "check bytes wait behind an older read"
  SCENARIO != 3 | exists i: phy_index_t do i < phy_count & phy[i].kind = RK_UPDATE endexists;
