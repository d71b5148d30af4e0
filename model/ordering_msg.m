-- SIZES
const
  NUM_PORTS: 2;
  NUM_LINES: 2;                      -- line l maps to channel l
  NUM_BEATS: 2;
  NUM_LINE_REQS: 7;
  NUM_REQS: 6;
  NUM_WRITES: 3;
  RD_ENTRIES: 1;
  WR_ENTRIES: 2;
  MAX_COMMITS: 2;                    -- writes to one line in the script

type
  port_t: 0..NUM_PORTS-1;
  line_t: 0..NUM_LINES-1;
  beat_t: 0..NUM_BEATS-1;
  lreq_t: 0..NUM_LINE_REQS-1;
  req_t: 0..NUM_REQS-1;
  value_t: 0..NUM_WRITES;            -- 0 is the reset contents, w+1 is write request w
  commit_t: 0..MAX_COMMITS;
  rd_slot_t: 0..RD_ENTRIES-1;
  wr_slot_t: 0..WR_ENTRIES-1;
  side_t: enum { SIDE_READ, SIDE_WRITE };
  line_data_t: array [beat_t] of value_t;
  beat_mask_t: array [beat_t] of boolean;

  line_status_t: enum { LR_IDLE, LR_PUSHED, LR_ARRIVED, LR_RELEASED };
  read_state_t: enum { RD_QUEUED, RD_FORWARD };
  switch_state_t: enum { SW_IDLE, SW_HOLD, SW_DONE };

  read_entry_t: record
    valid: boolean;
    lreq: lreq_t;
    state: read_state_t;
    source: wr_slot_t;               -- write entry it forwards from or waits on
    min_commit: commit_t;
    max_commit: commit_t;
  end;

  write_entry_t: record
    valid: boolean;
    data: line_data_t;
    written: beat_mask_t;
    holds: 0..RD_ENTRIES;            -- forwarding reads still to read out
    after_read: array [rd_slot_t] of boolean;
  end;

  channel_t: record
    fifo: array [port_t] of array [side_t] of lreq_t;
    rd: array [rd_slot_t] of read_entry_t;
    wr: array [wr_slot_t] of write_entry_t;
  end;

  message_t: record
    valid: boolean;
    data: line_data_t;
  end;

var
  status: array [lreq_t] of line_status_t;
  rob: array [lreq_t] of line_data_t;
  network: array [lreq_t] of message_t;
  channel: array [line_t] of channel_t;
  switch_state: switch_state_t;
  memory: array [line_t] of line_data_t;
  responded: array [req_t] of boolean;
  quiet: boolean;

  -- ghost history of every line in commit order
  commits: array [line_t] of commit_t;
  image: array [line_t] of array [commit_t] of line_data_t;

-- SCRIPT
-- Port 0 reads ID 0: AR0 line 0 then AR1 line 1. Port 1 reads ID 0: AR2 line 0.
-- Port 0 writes ID 0: AW0 full lines 0,1 then AW1 beat 1 of line 1. Port 1 writes ID 0: AW2 beat 0 of line 0.

function lreq_port(l: lreq_t): port_t;
begin
  if l = 2 | l = 6 then return 1; endif;
  return 0;
end;

function lreq_side(l: lreq_t): side_t;
begin
  if l < 3 then return SIDE_READ; endif;
  return SIDE_WRITE;
end;

function lreq_line(l: lreq_t): line_t;
begin
  if l = 1 | l = 4 | l = 5 then return 1; endif;
  return 0;
end;

function lreq_req(l: lreq_t): req_t;
begin
  switch l
  case 0, 1, 2: return l;
  case 3, 4: return 3;
  case 5: return 4;
  else return 5;
  endswitch;
end;

-- previous line request of the same port and side, in push order
function lreq_prev(l: lreq_t): lreq_t;
begin
  switch l
  case 1, 4, 5: return l - 1;
  else return l;
  endswitch;
end;

function lreq_writes(l: lreq_t; b: beat_t): boolean;
begin
  if l = 5 then return b = 1; endif;
  if l = 6 then return b = 0; endif;
  return true;
end;

function write_value(l: lreq_t): value_t;
begin
  return lreq_req(l) - 2;
end;

-- previous request of the same port and ID
function req_prev(q: req_t): req_t;
begin
  if q = 1 | q = 4 then return q - 1; endif;
  return q;
end;

-- HELPERS

function legal_read(line: line_t; min_commit: commit_t; max_commit: commit_t; data: line_data_t): boolean;
begin
  for k: commit_t do
    if k >= min_commit & k <= max_commit then
      if forall b: beat_t do image[line][k][b] = data[b] endforall then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure send(l: lreq_t; data: line_data_t);
begin
  assert !network[l].valid & status[l] = LR_PUSHED "second response for one line request";
  network[l].valid := true;
  network[l].data := data;
end;

function has_write(c: line_t): boolean;
begin
  return exists w: wr_slot_t do channel[c].wr[w].valid endexists;
end;

function write_slot_for_line(c: line_t): wr_slot_t;
begin
  for w: wr_slot_t do
    if channel[c].wr[w].valid then return w; endif;
  endfor;
  error "no write entry";
end;

function free_read_slot(c: line_t): rd_slot_t;
begin
  for r: rd_slot_t do
    if !channel[c].rd[r].valid then return r; endif;
  endfor;
  error "read CAM full";
end;

function free_write_slot(c: line_t): wr_slot_t;
begin
  for w: wr_slot_t do
    if !channel[c].wr[w].valid then return w; endif;
  endfor;
  error "write CAM full";
end;

procedure free_read(c: line_t; r: rd_slot_t);
begin
  undefine channel[c].rd[r];
  channel[c].rd[r].valid := false;
  for w: wr_slot_t do
    if channel[c].wr[w].valid then channel[c].wr[w].after_read[r] := false; endif;
  endfor;
end;

-- PORT SIDE

ruleset l: lreq_t do
  rule "push line request"
    status[l] = LR_IDLE
    & (lreq_prev(l) = l | status[lreq_prev(l)] != LR_IDLE)
    & isundefined(channel[lreq_line(l)].fifo[lreq_port(l)][lreq_side(l)])
  ==>
  begin
    status[l] := LR_PUSHED;
    channel[lreq_line(l)].fifo[lreq_port(l)][lreq_side(l)] := l;
  end;

  rule "receive response"
    network[l].valid
  ==>
  begin
    if status[l] != LR_PUSHED then
      error "response for a line request that is not outstanding";
    endif;
    status[l] := LR_ARRIVED;
    if lreq_side(l) = SIDE_READ then
      rob[l] := network[l].data;
    endif;
    undefine network[l];
    network[l].valid := false;
  end;
end;

-- ROB release, one ordering queue per port
ruleset l: lreq_t do
  rule "release read line"
    lreq_side(l) = SIDE_READ
    & status[l] = LR_ARRIVED
    & (lreq_prev(l) = l | status[lreq_prev(l)] = LR_RELEASED)
  ==>
  var q: req_t;
  begin
    q := lreq_req(l);
    assert req_prev(q) = q | responded[req_prev(q)] "R out of order within an ID";
    assert !responded[q] "R after the burst's last beat";
    status[l] := LR_RELEASED;
    undefine rob[l];
    responded[q] := true;
  end;
end;

-- B per burst, once every line is done, in order per ID
ruleset q: req_t do
  rule "send B"
    q >= 3 & !responded[q]
    & (req_prev(q) = q | responded[req_prev(q)])
    & forall l: lreq_t do lreq_req(l) != q | status[l] = LR_ARRIVED endforall
  ==>
  begin
    responded[q] := true;
    for l: lreq_t do
      if lreq_req(l) = q then status[l] := LR_RELEASED; endif;
    endfor;
  end;
end;

-- CHANNEL INSERT

ruleset c: line_t; p: port_t; s: side_t do
  rule "insert at CAM"
    !isundefined(channel[c].fifo[p][s])
    & (s = SIDE_READ -> exists r: rd_slot_t do !channel[c].rd[r].valid endexists)
    & (s = SIDE_WRITE -> exists w: wr_slot_t do !channel[c].wr[w].valid endexists)
  ==>
  var l: lreq_t;
      r: rd_slot_t;
      w: wr_slot_t;
      new_image: line_data_t;
  begin
    l := channel[c].fifo[p][s];
    undefine channel[c].fifo[p][s];
    if has_write(c) then w := write_slot_for_line(c); else undefine w; endif;
    if s = SIDE_READ then
      r := free_read_slot(c);
      channel[c].rd[r].valid := true;
      channel[c].rd[r].lreq := l;
      channel[c].rd[r].state := RD_QUEUED;
      channel[c].rd[r].min_commit := commits[c];
      channel[c].rd[r].max_commit := commits[c];
      if !isundefined(w) then
        channel[c].rd[r].source := w;
        if forall b: beat_t do channel[c].wr[w].written[b] endforall then
          channel[c].rd[r].state := RD_FORWARD;
          channel[c].wr[w].holds := channel[c].wr[w].holds + 1;
        endif;
      endif;

    else
      -- commit: merge into the unissued write or take a new entry
      if isundefined(w) then
        w := free_write_slot(c);
        channel[c].wr[w].valid := true;
        channel[c].wr[w].holds := 0;
        for b: beat_t do
          channel[c].wr[w].written[b] := false;
          channel[c].wr[w].data[b] := 0;
        endfor;
        for r2: rd_slot_t do
          channel[c].wr[w].after_read[r2] := channel[c].rd[r2].valid;
        endfor;
      endif;
      new_image := image[c][commits[c]];
      for b: beat_t do
        if lreq_writes(l, b) then
          channel[c].wr[w].written[b] := true;
          channel[c].wr[w].data[b] := write_value(l);
          new_image[b] := write_value(l);
        endif;
      endfor;
      commits[c] := commits[c] + 1;
      image[c][commits[c]] := new_image;

      -- reads that wait on or forward from this entry may see the merge
      for r2: rd_slot_t do
        if channel[c].rd[r2].valid then
          if !isundefined(channel[c].rd[r2].source) then
            if channel[c].rd[r2].source = w then
              channel[c].rd[r2].max_commit := commits[c];
            endif;
          endif;
        endif;
      endfor;

      send(l, new_image);
    endif;
  end;
end;

-- SCHEDULER

ruleset c: line_t; r: rd_slot_t do
  rule "issue read"
    switch_state != SW_HOLD
    & channel[c].rd[r].valid
    & channel[c].rd[r].state = RD_QUEUED
    & isundefined(channel[c].rd[r].source)
  ==>
  begin
    if !legal_read(c, channel[c].rd[r].min_commit, channel[c].rd[r].max_commit, memory[c]) then
      error "read returns data the ordering rules do not allow";
    endif;
    send(channel[c].rd[r].lreq, memory[c]);
    free_read(c, r);
  end;

  -- forwarded beats use free return cycles and need no DRAM command
  rule "forward read"
    channel[c].rd[r].valid
    & channel[c].rd[r].state = RD_FORWARD
  ==>
  var w: wr_slot_t;
  begin
    w := channel[c].rd[r].source;
    assert channel[c].wr[w].valid & channel[c].wr[w].holds > 0 "forward source freed";
    if !legal_read(c, channel[c].rd[r].min_commit, channel[c].rd[r].max_commit, channel[c].wr[w].data) then
      error "forwarded data the ordering rules do not allow";
    endif;
    send(channel[c].rd[r].lreq, channel[c].wr[w].data);
    channel[c].wr[w].holds := channel[c].wr[w].holds - 1;
    free_read(c, r);
  end;
end;

ruleset c: line_t; w: wr_slot_t do
  rule "issue write"
    switch_state != SW_HOLD
    & channel[c].wr[w].valid
    & channel[c].wr[w].holds = 0
    & forall r: rd_slot_t do !channel[c].wr[w].after_read[r] endforall
  ==>
  begin
    for b: beat_t do
      if channel[c].wr[w].written[b] then
        memory[c][b] := channel[c].wr[w].data[b];
      endif;
    endfor;
    for r: rd_slot_t do
      if channel[c].rd[r].valid then
        if !isundefined(channel[c].rd[r].source) then
          if channel[c].rd[r].source = w then
            assert channel[c].rd[r].state = RD_QUEUED "forward source issued";
            undefine channel[c].rd[r].source;
          endif;
        endif;
      endif;
    endfor;
    undefine channel[c].wr[w];
    channel[c].wr[w].valid := false;
  end;
end;

-- FREQUENCY SWITCH

rule "switch hold"
  switch_state = SW_IDLE
==>
begin
  switch_state := SW_HOLD;
end;

rule "switch resume"
  switch_state = SW_HOLD
==>
begin
  switch_state := SW_DONE;
end;

-- QUIESCENCE

function all_done(): boolean;
begin
  return (forall q: req_t do responded[q] endforall)
    & forall c: line_t do
        (forall r: rd_slot_t do !channel[c].rd[r].valid endforall)
        & (forall w: wr_slot_t do !channel[c].wr[w].valid endforall)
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
  for l: lreq_t do
    status[l] := LR_IDLE;
    undefine rob[l];
    undefine network[l];
    network[l].valid := false;
  endfor;
  for c: line_t do
    undefine channel[c];
    for r: rd_slot_t do channel[c].rd[r].valid := false; endfor;
    for w: wr_slot_t do channel[c].wr[w].valid := false; endfor;
    for b: beat_t do memory[c][b] := 0; endfor;
    commits[c] := 0;
    undefine image[c];
    image[c][0] := memory[c];
  endfor;
  for q: req_t do responded[q] := false; endfor;
  switch_state := SW_IDLE;
  quiet := false;
end;

-- PROPERTIES

invariant "every write reaches memory in commit order"
  all_done() ->
  forall c: line_t do
    forall b: beat_t do memory[c][b] = image[c][commits[c]][b] endforall
  endforall;

-- COVERAGE
cover "same-ID read data returns out of request order"
  status[1] = LR_ARRIVED & status[0] = LR_PUSHED;

cover "read forwarded from a write entry"
  exists c: line_t do exists r: rd_slot_t do
    channel[c].rd[r].valid & channel[c].rd[r].state = RD_FORWARD
  endexists endexists;

cover "read waits on a partial write"
  exists c: line_t do exists r: rd_slot_t do
    channel[c].rd[r].valid & channel[c].rd[r].state = RD_QUEUED & !isundefined(channel[c].rd[r].source)
  endexists endexists;

cover "write held behind an older read"
  exists c: line_t do exists w: wr_slot_t do exists r: rd_slot_t do
    channel[c].wr[w].valid & channel[c].wr[w].after_read[r]
  endexists endexists endexists;

cover "two writes merged in one entry"
  commits[0] = 2 & exists w: wr_slot_t do channel[0].wr[w].valid endexists
  & forall w: wr_slot_t do channel[0].wr[w].valid -> channel[0].wr[w].data[0] != 0 & channel[0].wr[w].written[1] endforall;

cover "backpressure during a switch hold"
  switch_state = SW_HOLD
  & (forall r: rd_slot_t do channel[0].rd[r].valid endforall)
  & exists p: port_t do !isundefined(channel[0].fifo[p][SIDE_READ]) endexists;

cover "B held behind an earlier burst of the ID"
  status[5] = LR_ARRIVED & !responded[3];
