`include "kmc_defs.vh"

module tb_kmc_cmdq #(
    parameter ECC_PRESENT = 1
);

  localparam RDQ = `KMC_RDQ_DEPTH;
  localparam WRQ = `KMC_WRQ_DEPTH;
  localparam RI = `KMC_RDQ_IDX_W;
  localparam WI = `KMC_WRQ_IDX_W;
  localparam NB = `KMC_RANKS * `KMC_BANKS;
  localparam ROW_W = `KMC_ROW_W;
  localparam HOLD_W = RI + 1;
  localparam RES = ECC_PRESENT ? `KMC_ECC_RESERVED : 0;
  localparam RD_OPEN = RDQ - RES;
  localparam WR_OPEN = WRQ - RES;
  localparam NL = 32;  // lines in play
  localparam RD_CAP = 40;
  localparam WR_CAP = 72;
  localparam CAP_SLACK = 34;
  localparam WATCHDOG = 3000;

  typedef logic [511:0] line_data_t;
  typedef logic [63:0] line_mask_t;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic grant_valid;
  logic [`KMC_PORT_W-1:0] grant_port;
  logic [`KMC_REQ_W-1:0] grant_req;
  logic int_valid;
  logic [`KMC_REQ_W-1:0] int_req;
  logic int_ready;
  logic [RI:0] rd_free;
  logic [WI:0] wr_free;
  logic [15:0] rd_age_cap;
  logic [15:0] wr_age_cap;
  logic wdone_valid;
  logic [`KMC_PORT_W-1:0] wdone_port;
  logic [`KMC_TAG_W-1:0] wdone_tag;
  logic [`KMC_RESP_W-1:0] wdone_resp;
  logic [RDQ-1:0] rdq_valid, rdq_ready, rdq_hit, rdq_urgent, rdq_capped;
  logic [RDQ*`KMC_RANK_W-1:0] rdq_rank;
  logic [RDQ*`KMC_BANK_W-1:0] rdq_bank;
  logic [RDQ*ROW_W-1:0] rdq_row;
  logic [RDQ*`KMC_LCOL_W-1:0] rdq_lcol;
  logic [RDQ*`KMC_CTAG_W-1:0] rdq_ctag;
  logic [RDQ*RDQ-1:0] rdq_older;
  logic [WRQ-1:0] wrq_valid, wrq_ready, wrq_hit, wrq_urgent, wrq_capped;
  logic [WRQ*`KMC_RANK_W-1:0] wrq_rank;
  logic [WRQ*`KMC_BANK_W-1:0] wrq_bank;
  logic [WRQ*ROW_W-1:0] wrq_row;
  logic [WRQ*`KMC_LCOL_W-1:0] wrq_lcol;
  logic [WRQ*WRQ-1:0] wrq_older;
  logic [RI:0] rdq_count;
  logic [WI:0] wrq_count;
  logic rd_wait_wr, wr_wait_rd;
  logic [NB-1:0] bank_busy;
  logic col_pick_valid, col_pick_write;
  logic [RI-1:0] col_pick_index;
  logic row_cmd_valid;
  logic [`KMC_CMD_W-1:0] row_cmd_type;
  logic [`KMC_RANK_W-1:0] row_cmd_rank;
  logic [`KMC_BANK_W-1:0] row_cmd_bank;
  logic [ROW_W-1:0] row_cmd_row;
  logic [NB-1:0] bank_open;
  logic [NB*ROW_W-1:0] bank_row;
  logic wbuf_valid, wbuf_merge, wbuf_lost;
  logic [WI-1:0] wbuf_slot;
  logic merge_done_valid, wr_done_valid, fwd_done_valid;
  logic [WI-1:0] merge_done_slot, wr_done_slot, fwd_done_slot;
  logic fwd_valid;
  logic [WI-1:0] fwd_slot;
  logic [RI-1:0] fwd_entry, fwd_done_entry;
  logic [`KMC_CTAG_W-1:0] fwd_ctag;

  // Inline ECC hooks, driven only with +ecc_on
  logic ecc_on = 1'b0;
  logic ecc_block;
  logic ecc_wait;
  logic [4:0] ecc_index;
  logic ecc_fill_now;
  logic ecc_fill_taken;
  logic [1:0] int_kind;
  logic int_wait = 1'b0;
  logic [WI-1:0] int_target;
  logic rmw_req_valid;
  logic [WI-1:0] rmw_req_slot;
  logic [4:0] rmw_req_index;
  logic [`KMC_RANK_W-1:0] rmw_req_rank;
  logic [`KMC_BANK_W-1:0] rmw_req_bank;
  logic [ROW_W-1:0] rmw_req_row;
  logic [`KMC_LCOL_W-1:0] rmw_req_lcol;
  logic rmw_done_valid;
  logic [WI-1:0] rmw_done_slot;
  logic rmw_done_poison;
  logic [WI-1:0] rd_issue_target;
  logic [WI-1:0] int_slot;
  logic int_done_valid;
  logic [WI-1:0] int_done_slot;
  logic fill_pick_valid;
  logic [4:0] fill_pick_index;
  logic pin_wr_valid;
  logic [4:0] pin_wr_index;
  logic unpin_fwd_valid;
  logic [4:0] unpin_fwd_index;
  logic pin_drop_valid;
  logic [4:0] pin_drop_index;
  logic [1:0] rd_issue_kind;
  logic [4:0] rd_issue_index;
  logic [`KMC_RANK_W-1:0] rd_issue_rank;
  logic [`KMC_BANK_W-1:0] rd_issue_bank;
  logic [ROW_W-1:0] rd_issue_row;
  logic [`KMC_LCOL_W-1:0] rd_issue_lcol;
  logic wr_issue_ecc;
  logic [4:0] wr_issue_index;
  logic [2:0] wr_issue_sub;

  kmc_cmdq #(
      .NUM_PORTS  (4),
      .ECC_PRESENT(ECC_PRESENT)
  ) dut (
      .*
  );

  always #5 clk = ~clk;

  // TEST STATUS
  int checks = 0;
  int errors = 0;
  longint cycle = 0;
  int forwards_seen = 0;
  int merges_seen = 0;
  int races_seen = 0;
  int read_races_seen = 0;
  int waits_seen = 0;

  `include "kmc_check.svh"

  // LINES
  // Keys below NL are data lines. Key NL + k is the check-byte line (line column 28) of the
  // row that holds data lines k and k + 16, and k is also their check-byte cache index.
  function automatic logic [`KMC_RANK_W-1:0] line_rank(int n);
    return n[0];
  endfunction
  function automatic logic [`KMC_BANK_W-1:0] line_bank(int n);
    return {2'b00, n[2:1]};
  endfunction
  function automatic logic [ROW_W-1:0] line_row(int n);
    return {{(ROW_W - 1) {1'b0}}, n[3]};
  endfunction
  function automatic logic [`KMC_LCOL_W-1:0] line_lcol(int n);
    return n >= NL ? 5'd28 : {4'b0, n[4]};
  endfunction
  function automatic int check_line_of(int n);
    return NL + n % 16;
  endfunction
  function automatic int cache_index_of(int n);
    return n % 16;
  endfunction
  function automatic int rb_of(int n);
    return {line_rank(n), line_bank(n)};
  endfunction

  function automatic line_data_t apply_bytes(line_data_t old, line_data_t data, line_mask_t mask);
    line_data_t result = old;
    for (int b = 0; b < 64; b++) if (mask[b]) result[b*8+:8] = data[b*8+:8];
    return result;
  endfunction

  function automatic logic [`KMC_REQ_W-1:0] make_req(bit write, int n, line_mask_t mask, int tag,
                                                     bit urgent);
    logic [`KMC_REQ_W-1:0] req = '0;
    req[`KMC_REQ_WRITE] = write;
    req[`KMC_REQ_RANK] = line_rank(n);
    req[`KMC_REQ_BANK] = line_bank(n);
    req[`KMC_REQ_ROW] = line_row(n);
    req[`KMC_REQ_LCOL] = line_lcol(n);
    req[`KMC_REQ_TAG] = tag[`KMC_TAG_W-1:0];
    req[`KMC_REQ_URGENT] = urgent;
    req[`KMC_REQ_MASK] = write ? mask : '0;
    return req;
  endfunction

  function automatic int line_of_fields(logic rank, logic [3:0] bank, logic [ROW_W-1:0] row,
                                        logic [4:0] lcol);
    if (bank[3:2] != 0 || row[ROW_W-1:1] != 0) return -1;
    if (lcol == 5'd28) return NL + int'({row[0], bank[1:0], rank});
    if (lcol[4:1] != 0) return -1;
    return {lcol[0], row[0], bank[1:0], rank};
  endfunction

  function automatic int line_of_req(logic [`KMC_REQ_W-1:0] req);
    return line_of_fields(req[`KMC_REQ_RANK], req[`KMC_REQ_BANK], req[`KMC_REQ_ROW],
                          req[`KMC_REQ_LCOL]);
  endfunction

  // REFERENCE OF LINE CONTENTS
  // Every write insert makes a new version of its line. A read returns the
  // version of its insert, or a later one made only by merges.
  line_data_t versions[NL][$];
  bit version_merged[NL][$];
  line_data_t memory[NL];

  // Write data of the inserts, by insert cycle
  typedef struct {
    bit valid;
    bit write;
    bit internal;
    int line;
    line_data_t data;
    line_mask_t mask;
    int version;
    int port;
    int tag;
    longint when;
    int kind;         // read: 0 port, 2 fill, 3 read-modify-write or scrub; write: WB_*
    int target;
    bit fill_taken;
    int companion;    // serial of the fill inserted beside a port read
    int fill_serial;  // fill a port read waits for, -1 for none
    int slot;         // int_slot of an internal write pop
    int open_free;    // open write entries free for the arbiter in the insert cycle
  } insert_t;

  insert_t ins_now, ins_last, ins_prev;
  bit pin_pending = 0;
  bit drop_due = 0;
  int drop_line = 0;

  // Entry records
  typedef struct {
    bit active;
    int line;
    int version;
    bit fwd;
    bit internal;
    longint born;
    logic [`KMC_CTAG_W-1:0] ctag;
    longint free_at;
    int kind;
    int target;
    int fill_serial;  // own serial for a fill, awaited fill for a port read
  } read_rec_t;

  typedef struct {
    bit active;
    int line;
    bit internal;
    longint born;
    bit issued;
    bit written;
    int merges;
    int holds;
    longint free_at;
    int kind;
    bit rmw_pending;
    bit data_pending;  // internal data not yet written (int_done)
  } write_rec_t;

  read_rec_t rd_rec[RDQ];
  write_rec_t wr_rec[WRQ];
  line_data_t slot_data[WRQ];
  line_mask_t slot_mask[WRQ];
  bit pending_new_valid[WRQ];
  insert_t pending_new[WRQ];
  longint pending_new_by[WRQ];
  int last_rd_entry;
  int last_wr_slot;
  int last_wbuf_merge;
  bit last_wbuf_lost;
  bit fill_pick_due;
  int fill_pick_line;
  int fill_pick_serial;
  bit fill_drop_due;  // the fill stops showing as queued from the next lookup
  int fill_drop_line;
  int fill_drop_serial;

  // Forwarded reads awaiting fwd_done
  line_data_t fwd_snapshot[RDQ];
  int fwd_source[RDQ];

  // DATAPATH EVENT QUEUES
  typedef struct {
    longint when;
    int slot;
    int entry;
  } dp_event_t;
  dp_event_t merge_q[$];
  dp_event_t wrdone_q[$];
  dp_event_t fwd_q[$];
  int dp_delay_max = 6;

  // INLINE ECC MODEL
  // With +ecc_on the testbench plays kmc_ecc and the merge engine: it answers the lookup of
  // every grant, inserts read-modify-write reads, scrubs and check-byte write-backs through the
  // internal port in order, and returns rmw_done and int_done.
  localparam int RD_PORT = 0;
  localparam int RD_FILL = 2;
  localparam int RD_RMW = 3;
  localparam int WB_PORT = 0;
  localparam int WB_CHECK = 1;  // check-byte write-back, int_kind 0
  localparam int WB_SCRUB = 2;  // scrub write-back, int_kind 1

  typedef struct {
    bit write;
    int kind;
    int line;
    line_mask_t mask;
    int target;
  } int_item_t;

  typedef struct {
    int port;
    int tag;
    logic [`KMC_RESP_W-1:0] resp;
    longint from;
    longint last;
  } b_due_t;

  typedef struct {
    bit active;
    int line;
    int slot;
    longint read_popped;
    bit dropped;
    line_data_t data;
  } scrub_t;

  bit ecc_mode = 0;
  bit no_scrub = 0;
  int trace_line = -1;  // +trace_line=n prints every event of line n
  int_item_t int_queue[$];
  int fill_pending[int];  // cache index to the serial of its fill, not yet picked
  longint fill_picked_at[int];
  int fill_serial_next = 0;
  dp_event_t rmw_q[$];
  dp_event_t intdone_q[$];
  b_due_t b_due[$];
  scrub_t scrub;
  int slot_port[WRQ];
  int slot_tag[WRQ];
  line_data_t rmw_snapshot[WRQ];  // line as its read-modify-write read found it
  int ecc_block_left = 0;
  bit rd_issue_due;
  read_rec_t rd_issue_rec;
  bit wr_issue_due;
  int wr_issue_line;

  // Cover counts of the ECC run
  int fills_taken = 0;
  int fill_waits = 0;
  int late_fill_reads = 0;  // reads told to wait for a fill already picked
  int rmw_reads = 0;
  int scrubs_kept = 0;
  int scrubs_dropped = 0;
  int check_writebacks = 0;
  int block_cycles = 0;
  int order_checks = 0;
  int block_run = 0;
  int scrub_capped = 0;

  function automatic bit partial_word(line_mask_t mask);
    for (int w = 0; w < 8; w++) if (mask[w*8+:8] != 8'h00 && mask[w*8+:8] != 8'hff) return 1;
    return 0;
  endfunction

  // Reserved read entries sure to be free in the next cycle, after the insert of this edge
  function automatic int reserved_reads_free();
    int free = 0;
    for (int e = RD_OPEN; e < RDQ; e++) if (!rdq_valid[e]) free++;
    if (int_valid && int_ready && !int_req[`KMC_REQ_WRITE]) free--;
    if (grant_valid && ecc_fill_taken) free--;
    return free;
  endfunction

  // STIMULUS CONTROL
  bit random_grants = 0;
  bit random_picks = 0;
  bit random_rows = 0;
  bit random_internal = 0;
  bit hold_write_picks = 0;
  int grant_percent = 70;
  int write_percent = 40;
  int full_percent = 50;
  // Directed requests are posted by sequence number and taken at the next edge
  int dir_grant_seq = 0;
  int dir_grant_taken = 0;
  logic [`KMC_REQ_W-1:0] dir_req;
  logic [`KMC_PORT_W-1:0] dir_port;
  int dir_pick_seq = 0;
  int dir_pick_taken = 0;
  bit dir_pick_write;
  int dir_pick_index;
  int dir_row_seq = 0;
  int dir_row_taken = 0;
  logic [`KMC_CMD_W-1:0] dir_row_type;
  int dir_row_line;
  bit dir_internal = 0;
  bit dir_int_valid = 0;
  logic [`KMC_REQ_W-1:0] dir_int_req;
  bit do_reset = 0;
  longint last_progress = 0;

  // BANK MODEL
  // Row commands are applied at the end of their cycle, so bank_open covers
  // every command placed before the current one.
  task automatic bank_apply();
    int rb;
    if (!row_cmd_valid) return;
    rb = {row_cmd_rank, row_cmd_bank};
    case (row_cmd_type)
      `KMC_CMD_ACT: begin
        bank_open[rb] <= 1'b1;
        bank_row[rb*ROW_W+:ROW_W] <= row_cmd_row;
      end
      `KMC_CMD_PRE, `KMC_CMD_REFPB: bank_open[rb] <= 1'b0;
      `KMC_CMD_REFP2B: begin
        bank_open[rb]   <= 1'b0;
        bank_open[rb+8] <= 1'b0;
      end
      `KMC_CMD_PREA, `KMC_CMD_REFAB, `KMC_CMD_SRE:
      for (int b = 0; b < `KMC_BANKS; b++) bank_open[row_cmd_rank*`KMC_BANKS+b] <= 1'b0;
      default: ;
    endcase
  endtask

  task automatic random_row_cmd();
    int rank = $urandom_range(0, 1);
    int bank = $urandom_range(0, 3);
    int rb = rank * `KMC_BANKS + bank;
    int kind = $urandom_range(0, 99);
    row_cmd_valid <= 1'b0;
    if (dir_row_seq != dir_row_taken) begin
      row_cmd_valid <= 1'b1;
      row_cmd_type  <= dir_row_type;
      row_cmd_rank  <= line_rank(dir_row_line);
      row_cmd_bank  <= line_bank(dir_row_line);
      row_cmd_row   <= line_row(dir_row_line);
      dir_row_taken = dir_row_seq;
      return;
    end
    if (!random_rows || $urandom_range(0, 99) >= 30) return;
    row_cmd_rank  <= rank[0];
    row_cmd_bank  <= bank[3:0];
    row_cmd_row   <= $urandom_range(0, 2);
    row_cmd_valid <= 1'b1;
    if (kind < 45) row_cmd_type <= bank_open[rb] ? `KMC_CMD_PRE : `KMC_CMD_ACT;
    else if (kind < 75) row_cmd_type <= bank_open[rb] ? `KMC_CMD_PRE : `KMC_CMD_REFPB;
    else if (kind < 85) row_cmd_type <= `KMC_CMD_PREA;
    else if (kind < 90) row_cmd_type <= `KMC_CMD_REFP2B;
    else if (kind < 95) row_cmd_type <= `KMC_CMD_REFAB;
    else if (kind < 97) row_cmd_type <= `KMC_CMD_SRE;
    else row_cmd_type <= `KMC_CMD_MRW;
  endtask

  // READ DATA CHECK
  task automatic check_read_data(int entry, line_data_t data, string how);
    int n = rd_rec[entry].line;
    int v0 = rd_rec[entry].version;
    bit ok = 0;
    for (int k = v0; k < versions[n].size(); k++) begin
      if (k > v0 && !version_merged[n][k]) break;
      if (versions[n][k] == data) begin
        ok = 1;
        break;
      end
    end
    `CHECK(ok, $sformatf(
           "%s read entry %0d line %0d returned data that is not version %0d or a later merge",
           how,
           entry,
           n,
           v0));
  endtask

  // RESET OF THE MODELS
  task automatic models_reset();
    for (int n = 0; n < NL; n++) begin
      versions[n].delete();
      version_merged[n].delete();
      versions[n].push_back(memory[n]);
      version_merged[n].push_back(1'b0);
    end
    foreach (rd_rec[i]) rd_rec[i] = '{default: 0};
    foreach (wr_rec[i]) wr_rec[i] = '{default: 0};
    foreach (pending_new_valid[i]) pending_new_valid[i] = 0;
    merge_q.delete();
    wrdone_q.delete();
    fwd_q.delete();
    ins_now  = '{default: 0};
    ins_last = '{default: 0};
    ins_prev = '{default: 0};
    pin_pending = 0;
    drop_due = 0;
    fill_pick_due = 0;
    fill_drop_due = 0;
    grant_valid <= 1'b0;
    int_valid <= 1'b0;
    col_pick_valid <= 1'b0;
    row_cmd_valid <= 1'b0;
    merge_done_valid <= 1'b0;
    wr_done_valid <= 1'b0;
    fwd_done_valid <= 1'b0;
    bank_open <= '0;
    int_queue.delete();
    fill_pending.delete();
    rmw_q.delete();
    intdone_q.delete();
    b_due.delete();
    scrub = '{default: 0};
    ecc_block_left = 0;
    rd_issue_due = 0;
    wr_issue_due = 0;
    ecc_block <= 1'b0;
    ecc_wait <= 1'b0;
    ecc_index <= '0;
    ecc_fill_now <= 1'b0;
    int_kind <= '0;
    int_target <= '0;
    rmw_done_valid <= 1'b0;
    rmw_done_slot <= '0;
    rmw_done_poison <= 1'b0;
    int_done_valid <= 1'b0;
    int_done_slot <= '0;
  endtask

  function automatic int pop_due(ref dp_event_t q[$]);
    for (int i = 0; i < q.size(); i++) begin
      if (q[i].when <= cycle) begin
        pop_due = i;
        return pop_due;
      end
    end
    return -1;
  endfunction

  // ORDER OF REQUESTS TO ONE LINE
  // An entry showing ready must have no older unissued write of its line, and a write no older
  // read of it still to be picked. A read-modify-write read goes under its own write, and a
  // forwarding read reads the write buffer, so neither orders anything.
  function automatic bit older_write_open(int line, longint born, int except);
    for (int j = 0; j < WRQ; j++)
    if (j != except && wr_rec[j].active && !wr_rec[j].issued && wr_rec[j].line == line &&
        wr_rec[j].born < born)
      return 1;
    return 0;
  endfunction

  function automatic bit older_read_open(int line, longint born);
    for (int j = 0; j < RDQ; j++)
    if (rd_rec[j].active && !rd_rec[j].fwd && rd_rec[j].free_at == 0 && rd_rec[j].line == line &&
        rd_rec[j].born < born)
      return 1;
    return 0;
  endfunction

  task automatic check_order();
    for (int e = 0; e < RDQ; e++) begin
      if (rd_rec[e].active && rdq_ready[e] && !(col_pick_valid && !col_pick_write && col_pick_index == e)) begin
        // A read-modify-write or scrub read is ordered by the age of its own write
        bit rmw = rd_rec[e].kind == RD_RMW && wr_rec[rd_rec[e].target].active;
        order_checks++;
        `CHECK(!older_write_open(rd_rec[e].line, rmw ? wr_rec[rd_rec[e].target].born : rd_rec[e].born,
                                 rmw ? rd_rec[e].target : -1),
               $sformatf("read entry %0d (kind %0d, line %0d) ready with an older unissued write of its line",
                         e, rd_rec[e].kind, rd_rec[e].line))
      end
    end
    for (int s = 0; s < WRQ; s++) begin
      if (wr_rec[s].active && wrq_ready[s] && !(col_pick_valid && col_pick_write && col_pick_index == s)) begin
        order_checks++;
        `CHECK(!older_write_open(wr_rec[s].line, wr_rec[s].born, s),
               $sformatf("write slot %0d (kind %0d, line %0d) ready with an older unissued write of its line",
                         s, wr_rec[s].kind, wr_rec[s].line))
        `CHECK(!older_read_open(wr_rec[s].line, wr_rec[s].born),
               $sformatf("write slot %0d (kind %0d, line %0d) ready with an older read of its line to pick",
                         s, wr_rec[s].kind, wr_rec[s].line))
      end
    end
  endtask

  // MAIN LOOP
  logic [RDQ-1:0] rdq_valid_last;
  logic [WRQ-1:0] wrq_valid_last;
  bit grant_write_last;

  // Open write entries the arbiter may use: wr_free while ecc_block is low.
  // A merge holds its credit until the pick check of G + 1.
  function automatic int open_writes_free();
    return WR_OPEN - $countones(wrq_valid[WR_OPEN-1:0]) -
        ((ins_last.valid && ins_last.write && !ins_last.internal && !(wrq_valid[wbuf_slot] && !wrq_valid_last[wbuf_slot])) ? 1 : 0);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      rdq_valid_last <= '0;
      wrq_valid_last <= '0;
      grant_write_last = 0;
    end else begin
      step();
    end
    if (do_reset) begin
      rst_n <= 1'b0;
      models_reset();
    end else begin
      rst_n <= 1'b1;
    end
    drive_next();
  end

  task automatic step();
    int s;
    int e;
    int n;
    int idx;
    bit int_fire;
    logic [RDQ-1:0] rd_new;
    logic [WRQ-1:0] wr_new;
    int new_count;

    // ISSUE REGISTERS OF LAST CYCLE'S PICKS
    if (rd_issue_due) begin
      n = rd_issue_rec.line;
      `CHECK(rd_issue_kind == 2'(rd_issue_rec.kind == RD_PORT ? (ecc_mode ? 1 : 0) : rd_issue_rec.kind),
             $sformatf("rd_issue_kind %0d for a read of kind %0d", rd_issue_kind, rd_issue_rec.kind))
      `CHECK(line_of_fields(rd_issue_rank, rd_issue_bank, rd_issue_row, rd_issue_lcol) == n,
             "rd_issue line")
      if (ecc_mode && rd_issue_rec.kind != RD_RMW)
        `CHECK(rd_issue_index == 5'(cache_index_of(n)), $sformatf("rd_issue_index %0d for a read of kind %0d, line %0d",
                                                                 rd_issue_index, rd_issue_rec.kind, n))
      if (rd_issue_rec.kind == RD_RMW) `CHECK(rd_issue_target == WI'(rd_issue_rec.target), "rd_issue_target")
    end
    rd_issue_due = 0;
    if (wr_issue_due) begin
      `CHECK(wr_issue_ecc == ecc_mode, "wr_issue_ecc of a port write")
      if (ecc_mode) `CHECK(wr_issue_index == 5'(cache_index_of(wr_issue_line)), "wr_issue_index")
    end
    wr_issue_due = 0;

    // FILL PICK
    // The ECC side hears of a fill pick one cycle after the pick register,
    // and stops reporting the fill as queued only then
    `CHECK(fill_pick_valid == fill_pick_due && (!fill_pick_due || fill_pick_index == 5'(cache_index_of(fill_pick_line))),
           $sformatf("fill_pick %0d index %0d, expected %0d for line %0d", fill_pick_valid, fill_pick_index,
                     fill_pick_due, fill_pick_line))
    fill_drop_due = fill_pick_due;
    fill_drop_line = fill_pick_line;
    fill_drop_serial = fill_pick_serial;
    fill_pick_due = 0;

    // CHECK-BYTE PINS
    // Every port write pins its line in G + 1, and a merge that committed
    // gives its spare pin back in G + 2
    `CHECK(pin_drop_valid == drop_due && (!drop_due || pin_drop_index == 5'(cache_index_of(drop_line))),
           $sformatf("pin_drop %0d index %0d, expected %0d for line %0d", pin_drop_valid, pin_drop_index,
                     drop_due, drop_line))
    drop_due = 0;

    // INSERT OF THIS CYCLE
    ins_prev = ins_last;
    ins_last = ins_now;
    ins_now  = '{default: 0};
    int_fire = int_valid & int_ready;
    `CHECK(!(int_ready && grant_valid), "int_ready with a grant in the register");
    if (grant_valid || int_fire) begin
      logic [`KMC_REQ_W-1:0] req = grant_valid ? grant_req : int_req;
      ins_now.valid = 1;
      ins_now.write = req[`KMC_REQ_WRITE];
      ins_now.internal = !grant_valid;
      ins_now.line = line_of_req(req);
      ins_now.mask = req[`KMC_REQ_MASK];
      ins_now.port = grant_valid ? grant_port : 0;
      ins_now.tag = req[`KMC_REQ_TAG];
      ins_now.when = cycle;
      ins_now.kind = grant_valid ? RD_PORT : req[`KMC_REQ_WRITE] ? (int_kind == 2'd1 ? WB_SCRUB : WB_CHECK)
          : int'(int_kind);
      ins_now.target = int_target;
      ins_now.companion = -1;
      ins_now.fill_serial = -1;
      n = ins_now.line;

      // Lookup answers and internal pops
      if (grant_valid && !ins_now.write) begin
        `CHECK(ecc_fill_taken == (ecc_mode && ecc_fill_now), "fill beside the read taken exactly when asked")
        if (ecc_fill_taken) begin
          ins_now.fill_taken = 1;
          ins_now.companion = fill_serial_next++;
          fill_pending[cache_index_of(n)] = ins_now.companion;
          fills_taken++;
        end
      end
      if (ecc_mode && grant_valid && ins_now.write && scrub.active && scrub.read_popped > 0 &&
          scrub.line == n)
        scrub.dropped = 1;
      if (int_fire && ecc_mode) begin
        int_item_t head = int_queue.pop_front();
        `CHECK(head.line == n && head.write == ins_now.write, "internal pop matches the queue head")
        if (ins_now.kind == WB_SCRUB) begin
          scrub.slot = int_slot;
          int_queue.push_back('{0, RD_RMW, n, '0, int'(int_slot)});
        end
        if (!ins_now.write && scrub.active && ins_now.target == scrub.slot && n == scrub.line)
          scrub.read_popped = cycle;
        if (ins_now.write) ins_now.slot = int_slot;
        if (ins_now.write) ins_now.open_free = open_writes_free();
      end
      // Internal writes make no version: check-byte lines are not modelled, and a kept scrub
      // write-back writes back what the line holds.
      if (n >= NL) begin
        ins_now.data = {16{$urandom()}};
      end else if (ins_now.write && (grant_valid || !ecc_mode)) begin
        ins_now.data = {16{$urandom()}};
        versions[n].push_back(apply_bytes(versions[n][$], ins_now.data, ins_now.mask));
        version_merged[n].push_back(1'b0);
        ins_now.version = versions[n].size() - 1;
        `CHECK(!(grant_valid && grant_write_last), "write grants in consecutive cycles");
      end else begin
        ins_now.version = versions[n].size() - 1;
      end
      last_progress = cycle;
    end
    grant_write_last = grant_valid && grant_req[`KMC_REQ_WRITE];
    if (!(grant_valid && !grant_req[`KMC_REQ_WRITE])) `CHECK(!ecc_fill_taken, "fill taken without a read grant")

    // Internal port rule: no grant in the register and a reserved entry of the kind free
    if (ecc_block) block_run++;
    else block_run = 0;
    if (ecc_mode && int_valid) begin
      bit free = 0;
      bit merge_wait;
      if (!int_req[`KMC_REQ_WRITE]) begin
        for (e = RD_OPEN; e < RDQ - (int_kind == 2'd3 ? 1 : 0); e++) if (!rdq_valid[e]) free = 1;
      end else begin
        for (s = WR_OPEN; s < WRQ - (int_kind == 2'd1 ? 1 : 0); s++) if (!wrq_valid[s]) free = 1;
        // A check-byte write-back may also take an open entry while two are free
        if (int_kind == 2'd0 && open_writes_free() >= 2) free = 1;
      end
      // Ready needs both, and an internal write also waits for the merge of
      // the last grant to be checked. Ready must follow once the block has
      // emptied the grant register.
      merge_wait = int_req[`KMC_REQ_WRITE] && ins_last.valid && ins_last.write && !ins_last.internal &&
          wbuf_merge;
      `CHECK(int_ready ? !grant_valid && free && !merge_wait : !(free && block_run >= 2 && !merge_wait), $sformatf(
             "int_ready %0d with grant %0d and a free reserved entry %0d (write %0d, kind %0d, reserved valid rd %b wr %b)",
             int_ready, grant_valid, free, int_req[`KMC_REQ_WRITE], int_kind, rdq_valid[RDQ-1:RD_OPEN],
             wrq_valid[WRQ-1:WR_OPEN]))
    end

    if (ins_now.valid && ins_now.line == trace_line)
      $display("TRACE %0d insert write %0d internal %0d kind %0d version %0d mask %h wait %0d fill %0d",
               cycle, ins_now.write, ins_now.internal, ins_now.kind, ins_now.version, ins_now.mask,
               ecc_wait, ins_now.fill_taken);
    if (col_pick_valid && (col_pick_write ? wr_rec[col_pick_index[WI-1:0]].line : rd_rec[col_pick_index].line) == trace_line)
      $display("TRACE %0d pick write %0d index %0d", cycle, col_pick_write, col_pick_index);

    // COLUMN PICK OF THIS CYCLE
    if (col_pick_valid && col_pick_write) begin
      s = col_pick_index;
      `CHECK(wr_rec[s].active && !wr_rec[s].issued, $sformatf("write pick of slot %0d not queued", s
             ));
      `CHECK(wr_rec[s].merges == 0, $sformatf("write slot %0d picked with a merge pending", s));
      `CHECK(wr_rec[s].holds == 0, $sformatf("write slot %0d picked with forward holds", s));
      `CHECK(!wr_rec[s].rmw_pending && !wr_rec[s].data_pending, $sformatf(
             "write slot %0d picked before its read-modify-write or internal data", s))
      wr_rec[s].issued = 1;
      n = wr_rec[s].line;
      if (ins_last.valid && !ins_last.write && ins_last.line == n) read_races_seen++;
      if (n < NL) memory[n] = apply_bytes(memory[n], slot_data[s], slot_mask[s]);
      if (wr_rec[s].kind == WB_PORT) begin
        wr_issue_due  = 1;
        wr_issue_line = n;
      end
      wrdone_q.push_back('{cycle + $urandom_range(2, dp_delay_max + 2), s, 0});
      last_progress = cycle;
    end
    if (col_pick_valid && !col_pick_write) begin
      e = col_pick_index;
      `CHECK(rd_rec[e].active && !rd_rec[e].fwd, $sformatf("read pick of entry %0d not queued", e));
      n = rd_rec[e].line;
      if (rd_rec[e].active && rd_rec[e].kind == RD_PORT && n < NL)
        check_read_data(e, memory[n], "picked");
      if (rd_rec[e].active) begin
        rd_issue_due = 1;
        rd_issue_rec = rd_rec[e];
      end
      if (rd_rec[e].kind == RD_FILL) begin
        fill_picked_at[rd_rec[e].fill_serial] = cycle;
        fill_pick_due    = 1;
        fill_pick_line   = n;
        fill_pick_serial = rd_rec[e].fill_serial;
      end
      if (n == trace_line || (rd_rec[e].kind == RD_RMW && wr_rec[rd_rec[e].target].line == trace_line))
        $display("TRACE %0d read pick entry %0d kind %0d target %0d", cycle, e, rd_rec[e].kind, rd_rec[e].target);
      if (rd_rec[e].kind == RD_RMW && ecc_mode) begin
        s = rd_rec[e].target;
        if (scrub.active && s == scrub.slot && n == scrub.line) scrub.data = memory[n];
        else rmw_snapshot[s] = memory[n];
        rmw_q.push_back('{cycle + $urandom_range(3, 6), s, 0});
        rmw_reads++;
      end
      rd_rec[e].free_at = cycle + 1;
      last_progress = cycle;
    end

    if (ins_now.valid && !ins_now.write && !ins_now.internal && ecc_mode && ecc_wait) begin
      if (ins_now.fill_taken) ins_now.fill_serial = ins_now.companion;
      else if (fill_pending.exists(cache_index_of(ins_now.line)))
        ins_now.fill_serial = fill_pending[cache_index_of(ins_now.line)];
      if (ins_now.fill_serial >= 0) fill_waits++;
    end

    // DATAPATH EVENTS OF THIS CYCLE
    if (rmw_done_valid) begin
      s = rmw_done_slot;
      if (wr_rec[s].line == trace_line)
        $display("TRACE %0d rmw_done slot %0d kind %0d poison %0d", cycle, s, wr_rec[s].kind, rmw_done_poison);
      `CHECK(wr_rec[s].active && wr_rec[s].rmw_pending, $sformatf("rmw_done for slot %0d with no read-modify-write", s))
      wr_rec[s].rmw_pending = 0;
      if (wr_rec[s].kind == WB_SCRUB) begin
        `CHECK(scrub.active && s == scrub.slot, "rmw_done of a scrub write-back not in flight")
        // A dropped write-back is retired: the entry is gone in D + 1 and never issues
        if (rmw_done_poison) begin
          slot_mask[s] = '0;
          wr_rec[s].free_at = cycle + 1;
          scrubs_dropped++;
        end else begin
          slot_mask[s] = '1;
          slot_data[s] = scrub.data;
          scrubs_kept++;
        end
        scrub.active = 0;
      end else begin
        b_due.push_back('{slot_port[s], slot_tag[s], rmw_done_poison ? `KMC_RESP_SLVERR : `KMC_RESP_OKAY,
                          cycle, cycle + 16});

        // Words written in part are completed with the read data
        slot_data[s] = apply_bytes(rmw_snapshot[s], slot_data[s], slot_mask[s]);
        for (int w = 0; w < 8; w++) if (slot_mask[s][w*8+:8] != 8'h00) slot_mask[s][w*8+:8] = 8'hff;
      end
    end
    if (int_done_valid) begin
      s = int_done_slot;
      `CHECK(wr_rec[s].active && wr_rec[s].data_pending, $sformatf("int_done for slot %0d not waiting", s))
      wr_rec[s].data_pending = 0;
    end
    if (merge_done_valid) begin
      s = merge_done_slot;
      wr_rec[s].merges--;
    end
    if (wr_done_valid) begin
      s = wr_done_slot;
      wr_rec[s].written = 1;
      if (wr_rec[s].holds == 0) wr_rec[s].free_at = cycle + 1;
    end
    if (fwd_done_valid) begin
      e = fwd_done_entry;
      s = fwd_done_slot;
      `CHECK(rd_rec[e].active && rd_rec[e].fwd && fwd_source[e] == s,
             "fwd_done for an entry not forwarding");
      `CHECK(slot_data[s] == fwd_snapshot[e], $sformatf("slot %0d changed under a forward", s));
      check_read_data(e, fwd_snapshot[e], "forwarded");
      rd_rec[e].free_at = cycle + 1;
      wr_rec[s].holds--;
      if (wr_rec[s].written && wr_rec[s].holds == 0) wr_rec[s].free_at = cycle + 1;
      last_progress = cycle;
    end

    // NEW ENTRIES FROM THE LAST INSERTS
    rd_new = rdq_valid & ~rdq_valid_last;
    wr_new = wrq_valid & ~wrq_valid_last;
    new_count = 0;
    for (e = 0; e < RDQ; e++) begin
      if (rd_new[e]) begin
        new_count++;
        `CHECK(!rd_rec[e].active, $sformatf("read entry %0d allocated twice", e));

        // Fill inserted beside its port read
        if (ins_last.valid && ins_last.fill_taken && e >= RD_OPEN) begin
          rd_rec[e] = '{default: 0};
          rd_rec[e].active = 1;
          rd_rec[e].line = check_line_of(ins_last.line);
          rd_rec[e].internal = 1;
          rd_rec[e].born = ins_last.when;
          rd_rec[e].kind = RD_FILL;
          rd_rec[e].fill_serial = ins_last.companion;
          `CHECK(line_of_fields(
                 rdq_rank[e], rdq_bank[e*4+:4], rdq_row[e*ROW_W+:ROW_W], rdq_lcol[e*5+:5]
                 ) == rd_rec[e].line, "fill entry names the check-byte line of its read");
          continue;
        end

        `CHECK(ins_last.valid && !ins_last.write, $sformatf(
               "read entry %0d appeared without an insert", e));
        `CHECK(ins_last.internal == (e >= RD_OPEN), $sformatf("read entry %0d in the wrong range", e
               ));
        if (ins_last.internal && ins_last.kind == RD_RMW)
          `CHECK(e != RDQ - 1, "read-modify-write read in the last reserved read entry")
        rd_rec[e] = '{default: 0};
        rd_rec[e].active = 1;
        rd_rec[e].line = ins_last.line;
        rd_rec[e].version = ins_last.version;
        rd_rec[e].internal = ins_last.internal;
        rd_rec[e].born = ins_last.when;
        rd_rec[e].ctag = {ins_last.port[`KMC_PORT_W-1:0], ins_last.tag[`KMC_TAG_W-1:0]};
        rd_rec[e].kind = ins_last.internal ? ins_last.kind : RD_PORT;
        rd_rec[e].target = ins_last.target;
        rd_rec[e].fill_serial = ins_last.internal ? -1 : ins_last.fill_serial;
        last_rd_entry = e;
        // A read told to wait for a fill that was picked by its insert cycle does not wait
        if (rd_rec[e].fill_serial >= 0) begin
          bit picked = fill_picked_at.exists(rd_rec[e].fill_serial) && fill_picked_at[rd_rec[e].fill_serial] < cycle;
          `CHECK(dut.u_rd_cam.rd_fill_wait_reg[e] == !picked, $sformatf(
                 "read entry %0d fill wait %0d for a fill picked %0d", e, dut.u_rd_cam.rd_fill_wait_reg[e], picked))
          if (picked) late_fill_reads++;
        end
        `CHECK(rdq_ctag[e*`KMC_CTAG_W+:`KMC_CTAG_W] == rd_rec[e].ctag, "read ctag");
        `CHECK(line_of_fields(
               rdq_rank[e], rdq_bank[e*4+:4], rdq_row[e*ROW_W+:ROW_W], rdq_lcol[e*5+:5]
               ) == ins_last.line, "read entry fields");
      end
    end
    `CHECK(new_count == (ins_last.valid && !ins_last.write) + ins_last.fill_taken,
           "one read entry per read insert, two with a fill");

    // First beat of a granted write names its slot. A merge whose target
    // shows in the pick register now loses and moves in G + 2.
    if (ins_last.valid && ins_last.write && !ins_last.internal) begin
      bit partial = ecc_mode && partial_word(ins_last.mask);
      bit lost = wbuf_merge && col_pick_valid && col_pick_write && col_pick_index == RI'(wbuf_slot);
      `CHECK(wbuf_valid && !wbuf_lost, "wbuf_valid missing in G + 1");
      if (!partial) b_due.push_back('{ins_last.port, ins_last.tag, `KMC_RESP_OKAY, cycle, cycle});
      if (ins_last.line == trace_line)
        $display("TRACE %0d write G+1 slot %0d merge %0d wdone %0d rmw_req %0d partial %0d", cycle,
                 wbuf_slot, wbuf_merge, wdone_valid, rmw_req_valid, partial);
      s = wbuf_slot;
      if (ecc_mode) begin
        if (partial) `CHECK(!wbuf_merge, "write with a partial word merged with ECC on")
        `CHECK(rmw_req_valid == (partial && !wbuf_merge), $sformatf(
               "rmw_req_valid %0d for a write with partial words %0d", rmw_req_valid, partial))
        if (rmw_req_valid)
          `CHECK(rmw_req_slot == wbuf_slot && rmw_req_index == 5'(cache_index_of(ins_last.line)) &&
                 line_of_fields(rmw_req_rank, rmw_req_bank, rmw_req_row, rmw_req_lcol) == ins_last.line,
                 "rmw_req slot, index and line")
        `CHECK(pin_wr_valid && pin_wr_index == 5'(cache_index_of(ins_last.line)), $sformatf(
               "pin_wr %0d index %0d for a port write of line %0d in slot %0d (mask %h)", pin_wr_valid,
               pin_wr_index, ins_last.line, wbuf_slot, ins_last.mask))
        pin_pending = 1;
        drop_due = wbuf_merge && !lost;
        drop_line = ins_last.line;
        if (partial && !wbuf_merge) int_queue.push_back('{0, RD_RMW, ins_last.line, '0, int'(wbuf_slot)});
      end
      last_wr_slot = s;
      last_wbuf_merge = wbuf_merge;
      last_wbuf_lost = lost;
      n = ins_last.line;
      if (lost) begin
        `CHECK(wr_rec[s].active && wr_rec[s].line == n, "lost merge named a slot of another line");
      end else if (wbuf_merge) begin
        merges_seen++;
        `CHECK(wr_rec[s].active && !wr_rec[s].issued && wr_rec[s].line == n && !wr_rec[s].internal,
               $sformatf("merge into slot %0d that is not an unissued port write of the line", s));
        `CHECK(!wr_rec[s].rmw_pending, $sformatf("merge into slot %0d with its read-modify-write outstanding", s));
        `CHECK(wr_rec[s].holds == 0, "merge into a write with forward holds");
        slot_data[s] = apply_bytes(slot_data[s], ins_last.data, ins_last.mask);
        slot_mask[s] = slot_mask[s] | ins_last.mask;
        wr_rec[s].merges++;
        merge_q.push_back('{cycle + 1 + $urandom_range(1, dp_delay_max), s, 0});
        version_merged[n][ins_last.version] = 1'b1;
      end else begin
        if (ins_last.valid && wr_rec[s].active) fail($sformatf("new write in busy slot %0d", s));
        pending_new_valid[s] = 1;
        pending_new[s] = ins_last;
        pending_new_by[s] = cycle + 1;
        if (col_pick_valid && col_pick_write && wr_rec[col_pick_index[WI-1:0]].line == n)
          races_seen++;
      end
    end else if (ins_prev.valid && ins_prev.write && !ins_prev.internal && last_wbuf_lost) begin
      s = wbuf_slot;
      `CHECK(wbuf_valid && wbuf_lost && !wbuf_merge && s != last_wr_slot,
             "lost merge not moved to a new slot in G + 2");
      if (wr_rec[s].active) fail($sformatf("lost merge moved to busy slot %0d", s));
      pending_new_valid[s] = 1;
      pending_new[s] = ins_prev;
      pending_new_by[s] = cycle;
      last_wr_slot = s;
      races_seen++;
    end else if (ins_prev.valid && ins_prev.write && !ins_prev.internal) begin
      `CHECK(wbuf_valid && !wbuf_lost && wbuf_slot == last_wr_slot && wbuf_merge == last_wbuf_merge,
             "wbuf in G + 2");
    end else begin
      `CHECK(!wbuf_valid && !wbuf_lost, "wbuf without a write");
    end
    `CHECK(pin_wr_valid == pin_pending, $sformatf("pin_wr %0d with %0d port writes granted last cycle",
                                                  pin_wr_valid, pin_pending))
    pin_pending = 0;

    new_count = 0;
    for (s = 0; s < WRQ; s++) begin
      if (wr_new[s]) begin
        insert_t w;
        new_count++;
        `CHECK(!wr_rec[s].active, $sformatf("write slot %0d allocated twice", s));
        if (pending_new_valid[s]) begin
          w = pending_new[s];
          pending_new_valid[s] = 0;
        end else begin
          `CHECK(ins_last.valid && ins_last.write && ins_last.internal, $sformatf(
                 "write slot %0d appeared without an insert", s));
          if (ecc_mode) `CHECK(s == ins_last.slot, $sformatf("new internal write in slot %0d, int_slot of the pop named %0d", s, ins_last.slot))
          // Only a check-byte write-back takes an open entry, and it must while two are free
          if (ecc_mode && ins_last.kind == WB_CHECK)
            `CHECK((s < WR_OPEN) == (ins_last.open_free >= 2), $sformatf(
                   "check-byte write-back in slot %0d with %0d open entries free at its insert", s,
                   ins_last.open_free))
          else `CHECK(s >= WR_OPEN, $sformatf("internal write in open slot %0d", s))
          if (ins_last.kind == WB_SCRUB) `CHECK(s != WRQ - 1, "scrub write-back in the last reserved write entry")
          w = ins_last;
        end
        wr_rec[s] = '{default: 0};
        wr_rec[s].active = 1;
        wr_rec[s].line = w.line;
        wr_rec[s].internal = w.internal;
        wr_rec[s].born = cycle - 1;
        wr_rec[s].kind = w.internal ? w.kind : WB_PORT;
        wr_rec[s].rmw_pending = ecc_mode && (w.internal ? w.kind == WB_SCRUB : partial_word(w.mask));
        wr_rec[s].data_pending = ecc_mode && w.internal && w.kind == WB_CHECK;
        if (wr_rec[s].data_pending) begin
          intdone_q.push_back('{cycle + $urandom_range(1, 8), s, 0});
          check_writebacks++;
        end
        slot_port[s] = w.port;
        slot_tag[s] = w.tag;
        slot_data[s] = w.data;
        slot_mask[s] = w.mask;
        `CHECK(line_of_fields(
               wrq_rank[s], wrq_bank[s*4+:4], wrq_row[s*ROW_W+:ROW_W], wrq_lcol[s*5+:5]) == w.line,
               "write entry fields");
      end
    end
    for (s = 0; s < WRQ; s++) begin
      if (pending_new_valid[s] && pending_new_by[s] < cycle)
        fail($sformatf("slot %0d never allocated", s));
    end

    // Forward of the read inserted two cycles ago
    if (fwd_valid) begin
      e = fwd_entry;
      s = fwd_slot;
      forwards_seen++;
      `CHECK(rd_rec[e].active && rd_rec[e].born == cycle - 2 && rd_rec[e].kind == RD_PORT,
             "fwd_entry is not the new port read");
      `CHECK(fwd_ctag == rd_rec[e].ctag, "fwd_ctag");
      `CHECK(
          wr_rec[s].active && !wr_rec[s].issued && wr_rec[s].line == rd_rec[e].line &&
              &slot_mask[s] && wr_rec[s].merges == 0,
          $sformatf("forward from slot %0d (kind %0d, mask %h, merges %0d, issued %0d) that is not a complete unissued write of the line",
                    s, wr_rec[s].kind, slot_mask[s], wr_rec[s].merges, wr_rec[s].issued));
      rd_rec[e].fwd   = 1;
      fwd_source[e]   = s;
      fwd_snapshot[e] = slot_data[s];
      wr_rec[s].holds++;
      fwd_q.push_back('{cycle + $urandom_range(1, dp_delay_max + 2), s, e});
    end

    // FREES
    for (e = 0; e < RDQ; e++) begin
      if (rd_rec[e].active && rd_rec[e].free_at != 0 && rd_rec[e].free_at <= cycle) begin
        rd_rec[e].active  = 0;
        rd_rec[e].free_at = 0;
      end
    end
    for (s = 0; s < WRQ; s++) begin
      if (wr_rec[s].active && wr_rec[s].free_at != 0 && wr_rec[s].free_at <= cycle) begin
        wr_rec[s] = '{default: 0};
      end
    end

    // STATE CHECKS
    for (e = 0; e < RDQ; e++) begin
      `CHECK(rdq_valid[e] == rd_rec[e].active, $sformatf("rdq_valid[%0d]", e));
      if (rd_rec[e].active) begin
        n = rd_rec[e].line;
        `CHECK(rdq_hit[e] == (bank_open[rb_of(n)] && bank_row[rb_of(n)*ROW_W+:ROW_W] == line_row(n
               )), $sformatf("rdq_hit[%0d]", e));
        if (rd_rec[e].fwd) `CHECK(!rdq_ready[e], "forwarding read is ready");
        if (rd_rec[e].fill_serial >= 0 && rd_rec[e].kind == RD_PORT)
          `CHECK(!rdq_ready[e] || (fill_picked_at.exists(rd_rec[e].fill_serial) &&
                                   cycle > fill_picked_at[rd_rec[e].fill_serial]),
                 $sformatf("read entry %0d ready before the column pick of its fill", e))
        if (cycle - rd_rec[e].born <= RD_CAP) `CHECK(!rdq_capped[e], "read capped early");
        if (cycle - rd_rec[e].born > RD_CAP + CAP_SLACK) `CHECK(rdq_capped[e], "read not capped");
        for (int j = 0; j < RDQ; j++) begin
          if (j != e && rd_rec[j].active && rd_rec[j].born != rd_rec[e].born) begin
            `CHECK(rdq_older[e*RDQ+j] == (rd_rec[j].born < rd_rec[e].born), "read age matrix");
          end
        end
      end
    end
    for (s = 0; s < WRQ; s++) begin
      `CHECK(wrq_valid[s] == wr_rec[s].active, $sformatf("wrq_valid[%0d]", s));
      if (wr_rec[s].active) begin
        n = wr_rec[s].line;
        `CHECK(wrq_hit[s] == (bank_open[rb_of(n)] && bank_row[rb_of(n)*ROW_W+:ROW_W] == line_row(n
               )), $sformatf("wrq_hit[%0d]", s));
        if (wr_rec[s].issued || wr_rec[s].merges != 0 || wr_rec[s].holds != 0 ||
            wr_rec[s].rmw_pending || wr_rec[s].data_pending) begin
          `CHECK(!wrq_ready[s] || (col_pick_valid && col_pick_write && col_pick_index == s),
                 $sformatf("write slot %0d ready while issued, merging, held or waiting for data", s));
        end
        // A scrub write-back is capped from its insert, a check-byte write-back ages like a port write
        if (ecc_mode && wr_rec[s].kind == WB_SCRUB) begin
          `CHECK(wrq_capped[s], $sformatf("scrub write-back in slot %0d not capped from its insert", s))
          if (cycle == wr_rec[s].born + 1) scrub_capped++;
        end else if (cycle - wr_rec[s].born <= WR_CAP)
          `CHECK(!wrq_capped[s], $sformatf("write slot %0d (kind %0d, born %0d) capped early", s,
                                           wr_rec[s].kind, wr_rec[s].born));
        if (cycle - wr_rec[s].born > WR_CAP + CAP_SLACK) `CHECK(wrq_capped[s], "write not capped");
        for (int j = 0; j < WRQ; j++) begin
          if (j != s && wr_rec[j].active) begin
            `CHECK(wrq_older[s*WRQ+j] == (wr_rec[j].born < wr_rec[s].born), "write age matrix");
          end
        end
      end
    end
    `CHECK(rdq_count == $countones(rdq_valid) && wrq_count == $countones(wrq_valid),
           "occupancy counts");
    if (ecc_block) begin
      `CHECK(rd_free == 0 && wr_free == 0, "free counts zero while ecc_block is high")
      block_cycles++;
    end else begin
      `CHECK(rd_free == RD_OPEN - $countones(rdq_valid[RD_OPEN-1:0]), "rd_free");
      `CHECK(wr_free == open_writes_free(), "wr_free");
    end
    check_order();

    // Write responses, due in G + 1 or after the read-modify-write
    if (wdone_valid) begin
      int found = -1;
      // Two writes of one port and tag may be in flight, so the one due soonest is taken
      foreach (b_due[i])
      if (b_due[i].port == int'(wdone_port) && b_due[i].tag == int'(wdone_tag) &&
          b_due[i].resp == wdone_resp && b_due[i].from <= cycle &&
          (found < 0 || b_due[i].last < b_due[found].last))
        found = i;
      `CHECK(found >= 0, $sformatf("wdone port %0d tag %0d resp %0d not expected", wdone_port,
                                   wdone_tag, wdone_resp))
      if (trace_line >= 0) $display("TRACE %0d wdone port %0d tag %0d resp %0d", cycle, wdone_port, wdone_tag, wdone_resp);
      if (found >= 0) b_due.delete(found);
    end
    foreach (b_due[i]) if (b_due[i].last < cycle) begin
      fail($sformatf("wdone of port %0d tag %0d missing since cycle %0d (line of the last insert %0d)",
                     b_due[i].port, b_due[i].tag, b_due[i].from, ins_prev.line));
      b_due.delete(i);
      break;
    end
    begin
      logic [NB-1:0] busy = '0;
      for (e = 0; e < RDQ; e++) if (rd_rec[e].active) busy[rb_of(rd_rec[e].line)] = 1'b1;
      for (s = 0; s < WRQ; s++) if (wr_rec[s].active) busy[rb_of(wr_rec[s].line)] = 1'b1;
      `CHECK(bank_busy == busy, "bank_busy");
    end

    if (rdq_count == 0 && wrq_count == 0) last_progress = cycle;
    if (cycle - last_progress > WATCHDOG)
      $fatal(1, "TEST FAILED: no progress for %0d cycles", WATCHDOG);

    rdq_valid_last <= rdq_valid;
    wrq_valid_last <= wrq_valid;
    bank_apply();
  endtask

  // NEXT-CYCLE INPUTS
  task automatic drive_next();
    int idx;
    int candidates[$];
    bit grant_read_now = grant_valid && !grant_req[`KMC_REQ_WRITE];
    bit grant_write_now = grant_valid && grant_req[`KMC_REQ_WRITE];

    if (fill_drop_due && fill_pending.exists(cache_index_of(fill_drop_line)) &&
        fill_pending[cache_index_of(fill_drop_line)] == fill_drop_serial)
      fill_pending.delete(cache_index_of(fill_drop_line));
    fill_drop_due = 0;

    // Grants, with the ECC lookup answers of the same cycle
    grant_valid <= 1'b0;
    ecc_wait <= 1'b0;
    ecc_fill_now <= 1'b0;
    if (dir_grant_seq != dir_grant_taken) begin
      grant_valid <= 1'b1;
      grant_req   <= dir_req;
      grant_port  <= dir_port;
      ecc_index   <= 5'(cache_index_of(line_of_req(dir_req)));
      dir_grant_taken = dir_grant_seq;
    end else if (rst_n && !do_reset && random_grants && $urandom_range(0, 99) < grant_percent) begin
      bit write = $urandom_range(0, 99) < write_percent;
      bit rd_ok = rd_free > (grant_read_now ? 1 : 0);
      bit wr_ok = wr_free > 0 && !grant_write_now;
      line_mask_t mask = $urandom_range(
          0, 99
      ) < full_percent ? '1 : {$urandom(), $urandom()} | 64'h1;
      if (write ? wr_ok : rd_ok) begin
        int n = $urandom_range(0, NL - 1);
        int index = cache_index_of(n);
        grant_valid <= 1'b1;
        grant_port <= $urandom_range(0, 3);
        grant_req <= make_req(write, n, mask, $urandom_range(0, 31), $urandom_range(0, 3) == 0);
        ecc_index <= 5'(index);

        // A read waits for a fill already on its way, or brings one when a reserved entry is
        // sure to be free. A pending fill is marked at once, so no second one is asked for.
        if (ecc_mode && !write) begin
          if (fill_pending.exists(index)) begin
            ecc_wait <= $urandom_range(0, 99) < 70;
          end else if (reserved_reads_free() > 0 && $urandom_range(0, 99) < 50) begin
            ecc_wait <= 1'b1;
            ecc_fill_now <= 1'b1;
            fill_pending[index] = -2;
          end
        end
      end
    end

    // Free counts held at zero by kmc_ecc
    if (ecc_mode && random_grants && rst_n && !do_reset) begin
      if (ecc_block_left > 0) ecc_block_left--;
      else if ($urandom_range(0, 99) < 2) ecc_block_left = $urandom_range(1, 20);
      ecc_block <= ecc_block_left > 0;
    end else begin
      ecc_block_left = 0;
      ecc_block <= 1'b0;
    end

    // Internal requests
    if (ecc_mode) begin
      if (random_internal && rst_n && !do_reset) begin
        if ($urandom_range(0, 99) < 2)
          int_queue.push_back('{1, WB_CHECK, NL + $urandom_range(0, 15), {$urandom(), $urandom()} | 64'h1, 0});
        if (!scrub.active && !no_scrub && $urandom_range(0, 99) < 1) begin
          scrub = '{default: 0};
          scrub.active = 1;
          scrub.slot = -1;
          scrub.line = $urandom_range(0, NL - 1);
          int_queue.push_back('{1, WB_SCRUB, scrub.line, '0, 0});
        end
      end
      int_valid <= 1'b0;
      if (int_queue.size() != 0 && rst_n && !do_reset) begin
        int_item_t head = int_queue[0];
        int_valid <= 1'b1;
        int_req <= make_req(head.write, head.line, head.mask, 0, 0);
        int_kind <= head.write ? (head.kind == WB_SCRUB ? 2'd1 : 2'd0) : 2'(head.kind);
        int_target <= WI'(head.target);
      end
    end else if (dir_internal) begin
      int_valid <= dir_int_valid;
      int_req   <= dir_int_req;
    end else if (random_internal && rst_n && !do_reset) begin
      if (!int_valid || int_ready) begin
        int_valid <= $urandom_range(0, 99) < 20;
        int_req <= make_req(
            $urandom_range(0, 1), $urandom_range(0, NL - 1), '1, $urandom_range(0, 31), 0
        );
      end
    end else begin
      int_valid <= 1'b0;
    end

    // Column picks. The entry in the pick register now still shows ready,
    // so it is masked as kmc_sched masks its bank.
    col_pick_valid <= 1'b0;
    if (dir_pick_seq != dir_pick_taken) begin
      col_pick_valid <= 1'b1;
      col_pick_write <= dir_pick_write;
      col_pick_index <= dir_pick_index;
      dir_pick_taken = dir_pick_seq;
    end else if (random_picks && rst_n && $urandom_range(0, 99) < 60) begin
      for (int e = 0; e < RDQ; e++) begin
        if (rdq_ready[e] && !(col_pick_valid && !col_pick_write && col_pick_index == e))
          candidates.push_back(e);
      end
      if (!hold_write_picks) begin
        for (int s = 0; s < WRQ; s++) begin
          if (wrq_ready[s] && !(col_pick_valid && col_pick_write && col_pick_index == s))
            candidates.push_back(RDQ + s);
        end
      end
      if (candidates.size() > 0) begin
        idx = candidates[$urandom_range(0, candidates.size()-1)];
        col_pick_valid <= 1'b1;
        col_pick_write <= idx >= RDQ;
        col_pick_index <= (idx >= RDQ) ? idx - RDQ : idx;
      end
    end

    random_row_cmd();

    // Datapath handshakes
    merge_done_valid <= 1'b0;
    wr_done_valid <= 1'b0;
    fwd_done_valid <= 1'b0;
    if (rst_n && !do_reset) begin
      idx = pop_due(merge_q);
      if (idx >= 0) begin
        merge_done_valid <= 1'b1;
        merge_done_slot  <= merge_q[idx].slot;
        merge_q.delete(idx);
      end
      idx = pop_due(wrdone_q);
      if (idx >= 0) begin
        wr_done_valid <= 1'b1;
        wr_done_slot  <= wrdone_q[idx].slot;
        wrdone_q.delete(idx);
      end
      idx = pop_due(fwd_q);
      if (idx >= 0) begin
        fwd_done_valid <= 1'b1;
        fwd_done_slot  <= fwd_q[idx].slot;
        fwd_done_entry <= fwd_q[idx].entry;
        fwd_q.delete(idx);
      end

      // The scrub write-back is dropped after a later write of its line, or for an
      // uncorrectable word
      rmw_done_valid <= 1'b0;
      int_done_valid <= 1'b0;
      idx = pop_due(rmw_q);
      if (idx >= 0) begin
        int slot = rmw_q[idx].slot;
        rmw_done_valid  <= 1'b1;
        rmw_done_slot   <= WI'(slot);
        rmw_done_poison <= wr_rec[slot].kind == WB_SCRUB ? scrub.dropped || $urandom_range(0, 99) < 15
            : $urandom_range(0, 99) < 5;
        rmw_q.delete(idx);
      end
      idx = pop_due(intdone_q);
      if (idx >= 0) begin
        int_done_valid <= 1'b1;
        int_done_slot  <= WI'(intdone_q[idx].slot);
        intdone_q.delete(idx);
      end
    end else begin
      rmw_done_valid <= 1'b0;
      int_done_valid <= 1'b0;
    end
  endtask

  // DIRECTED HELPERS
  // tick() returns just after an edge, so DUT outputs show the new cycle.
  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  function automatic int new_read_entry();
    for (int e = 0; e < RDQ; e++) if (rdq_valid[e] && !rdq_valid_last[e]) return e;
    return -1;
  endfunction

  function automatic int new_write_slot();
    for (int s = 0; s < WRQ; s++) if (wrq_valid[s] && !wrq_valid_last[s]) return s;
    return -1;
  endfunction

  // Posts a grant for the next edge and returns in its insert cycle G
  task automatic grant(bit write, int n, line_mask_t mask, int port = 1, int tag = 3);
    dir_req  = make_req(write, n, mask, tag, 0);
    dir_port = port[`KMC_PORT_W-1:0];
    dir_grant_seq++;
    tick();
  endtask

  // Grant, then return in G + 1 with the entry or slot it got
  task automatic insert(bit write, int n, line_mask_t mask, output int index);
    grant(write, n, mask);
    tick();
    index = write ? int'(wbuf_slot) : new_read_entry();
  endtask

  // Posts a column pick that shows in the pick register after the next edge
  task automatic pick(bit write, int index);
    dir_pick_write = write;
    dir_pick_index = index;
    dir_pick_seq++;
  endtask

  // Posts a row command that shows in the row pick register after the next edge
  task automatic row(logic [`KMC_CMD_W-1:0] kind, int n);
    dir_row_type = kind;
    dir_row_line = n;
    dir_row_seq++;
  endtask

  task automatic drain(int limit = 2000);
    int waited = 0;
    random_picks = 1;
    while ((rdq_count != 0 || wrq_count != 0 || merge_q.size() != 0 || wrdone_q.size() != 0 ||
                fwd_q.size() != 0 || int_queue.size() != 0 || rmw_q.size() != 0 ||
                intdone_q.size() != 0) && waited < limit) begin
      tick();
      waited++;
    end
    `CHECK(rdq_count == 0 && wrq_count == 0, "queues did not drain")
    random_picks = 0;
    tick(2);
  endtask

  task automatic expect_memory();
    for (int n = 0; n < NL; n++) begin
      `CHECK(memory[n] == versions[n][$], $sformatf("line %0d holds a stale version", n))
    end
  endtask

  // DIRECTED CASES
  task automatic case_forward();
    int w;
    int r;
    insert(1, 1, '1, w);
    insert(0, 1, '0, r);
    tick();
    `CHECK(fwd_valid && fwd_slot == w && fwd_entry == r, "full write hit is forwarded in G + 2")
    `CHECK(!wrq_ready[w] && !rdq_ready[r], "forward source and forwarding read not ready")
    tick(14);
    `CHECK(!rdq_valid[r], "forwarding read freed by fwd_done")
    `CHECK(wrq_ready[w], "forward source ready after fwd_done")
    drain();
  endtask

  task automatic case_partial_wait();
    int w;
    int r;
    insert(1, 2, 64'h00ff, w);
    insert(0, 2, '0, r);
    tick();
    `CHECK(!fwd_valid, "partial hit is not forwarded")
    tick(2);
    `CHECK(rdq_valid[r] && !rdq_ready[r] && rd_wait_wr, "read waits on a partial write")
    pick(1, w);
    tick();
    `CHECK(col_pick_valid && col_pick_write && col_pick_index == w, "directed pick")
    tick();
    `CHECK(rdq_ready[r] && !rd_wait_wr, "read ready after the write was picked")
    waits_seen++;
    drain();
  endtask

  task automatic case_merge();
    int w;
    int w2;
    insert(1, 3, 64'h0f0f, w);
    insert(1, 3, 64'hf000_0000_0000_f0f0, w2);
    `CHECK(wbuf_valid && wbuf_merge && w2 == w, "partial write merges into the queued write")
    `CHECK(!wrq_ready[w], "merge target not ready while merge pending")
    tick();
    `CHECK(wbuf_valid && wbuf_merge && wbuf_slot == w, "merge beat in G + 2")
    drain();
  endtask

  task automatic case_hold_waw();
    int w1;
    int w2;
    int r;
    insert(1, 4, '1, w1);
    insert(0, 4, '0, r);
    tick();
    `CHECK(fwd_valid, "read of a complete write forwards")
    insert(1, 4, 64'h3, w2);
    `CHECK(!wbuf_merge && w2 != w1, "write after a forwarded write takes a new entry")
    `CHECK(wrq_valid[w2] && !wrq_ready[w2], "newer write waits for the older one")
    tick(14);
    `CHECK(wrq_ready[w1] && !wrq_ready[w2], "older write ready once its holds are gone")
    pick(1, w1);
    tick(2);
    `CHECK(wrq_ready[w2], "newer write ready after the older one was picked")
    drain();
  endtask

  task automatic case_war();
    int r;
    int w;
    insert(0, 5, '0, r);
    insert(1, 5, '1, w);
    `CHECK(!wrq_ready[w] && wr_wait_rd, "write waits on the older read of its line")
    pick(0, r);
    tick(2);
    `CHECK(wrq_ready[w] && !wr_wait_rd, "write ready after the read was picked")
    drain();
  endtask

  task automatic case_other_lines();
    int r;
    int w;
    insert(0, 6, '0, r);
    insert(1, 7, 64'h1, w);
    `CHECK(rdq_ready[r] && !wrq_ready[w], "new write not ready in G + 1")
    tick();
    `CHECK(rdq_ready[r] && wrq_ready[w], "requests to different lines are not ordered")
    drain();
  endtask

  // DR-3: the merge target is picked in the insert cycle of the new write,
  // or one cycle before it
  task automatic case_merge_race(bit early);
    int w1;
    insert(1, 8, 64'h00ff_00ff, w1);
    tick();
    if (early) pick(1, w1);
    grant(1, 8, 64'hff00_0000, 2, 5);
    `CHECK(early == (col_pick_valid && col_pick_write && col_pick_index == w1),
           "pick placement around G")
    if (!early) pick(1, w1);
    tick();
    if (early) begin
      `CHECK(wbuf_valid && !wbuf_merge && wbuf_slot != w1,
             "write takes a new entry when its target was picked before G")
      `CHECK(wrq_valid[wbuf_slot], "new entry written in G")
    end else begin
      `CHECK(wbuf_valid && wbuf_merge && wbuf_slot == w1 && !wbuf_lost,
             "first beat names the merge target picked in G + 1")
    end
    tick();
    `CHECK(wbuf_valid && !wbuf_merge && wbuf_slot != w1 && wbuf_lost == !early,
           "second beat names the new entry, with wbuf_lost after a late pick")
    `CHECK(wrq_valid[last_wr_slot] && !wrq_ready[w1], "new entry after the lost merge")
    races_seen++;
    drain();
  endtask

  // A read of a complete write is granted in the cycle the write is picked.
  // The read must not forward. It reads DRAM behind the write and returns
  // the write's data. With write_after, a write of the line granted in
  // G + 1 must wait for that read.
  task automatic case_forward_race(bit write_after);
    int n = 26 + write_after;
    int w;
    int r;
    int w2;
    line_data_t written;
    row(`KMC_CMD_ACT, n);
    tick(2);
    insert(1, n, '1, w);
    written = versions[n][$];
    grant(0, n, '0, 2, 6);
    `CHECK(wrq_ready[w], "write pickable in the read's insert cycle")
    pick(1, w);
    if (write_after) grant(1, n, 64'hffff_0000, 3, 7);
    else tick();
    `CHECK(col_pick_valid && col_pick_write && col_pick_index == w, "write picked in G")
    r = new_read_entry();
    `CHECK(r >= 0 && !rdq_ready[r], "read entry written in G")
    tick();
    `CHECK(!fwd_valid, "no forward from a write picked in the insert cycle")
    `CHECK(rdq_valid[r] && rdq_ready[r] && rdq_hit[r] && !dut.u_rd_cam.rd_fwd_reg[r],
           "read becomes a ready row-hit DRAM read")
    `CHECK(dut.u_wr_cam.wr_holds_reg[w*HOLD_W+:HOLD_W] == 0, "no hold left on the picked write")
    if (write_after) begin
      w2 = wbuf_slot;
      `CHECK(w2 != w && wrq_valid[w2] && !wrq_ready[w2] && wr_wait_rd,
             "newer write waits for the read that lost its forward")
    end
    pick(0, r);
    tick();
    `CHECK(col_pick_valid && !col_pick_write && col_pick_index == r, "read picked after the write")
    `CHECK(memory[n] == written, "read returns the data of the write picked before it")
    tick(2);
    if (write_after) `CHECK(wrq_ready[w2], "newer write ready once the read was picked")
    tick(dp_delay_max + 4);
    `CHECK(!wrq_valid[w], "picked write freed by wr_done with no hold")
    read_races_seen++;
    drain();
  endtask

  // A read granted in the cycle its partial write is picked does not wait
  task automatic case_wait_race();
    int n = 28;
    int w;
    int r;
    insert(1, n, 64'h00ff, w);
    grant(0, n, '0, 2, 6);
    pick(1, w);
    tick();
    r = new_read_entry();
    tick();
    `CHECK(!fwd_valid, "partial hit is not forwarded")
    `CHECK(rdq_ready[r] && !dut.u_rd_cam.rd_wait_reg[r], "wait on a write picked in G clears at once")
    drain();
  endtask

  // A write granted in the cycle the older read of its line is picked
  task automatic case_war_race();
    int n = 29;
    int r;
    int w;
    insert(0, n, '0, r);
    grant(1, n, '1, 2, 6);
    pick(0, r);
    tick();
    w = wbuf_slot;
    tick();
    `CHECK(wrq_ready[w] && !wr_wait_rd, "no wait on a read picked in G")
    drain();
  endtask

  // A port write meets an internal write of its line picked in its insert
  // cycle. It takes a new entry and needs no wait on the older one.
  task automatic case_waw_race();
    int n = 30;
    int w;
    int w2;
    dir_int_req   = make_req(1, n, '1, 7, 0);
    dir_int_valid = 1;
    dir_internal  = 1;
    tick();
    dir_int_valid = 0;
    tick();
    dir_internal = 0;
    w = new_write_slot();
    tick();
    `CHECK(w >= WR_OPEN && wrq_ready[w], "internal write queued")
    grant(1, n, '1, 2, 6);
    pick(1, w);
    tick();
    `CHECK(wbuf_valid && !wbuf_merge && wbuf_slot != w, "no merge into an internal write")
    w2 = wbuf_slot;
    tick();
    `CHECK(wrq_ready[w2] && !dut.u_wr_cam.wr_waw_reg[w2], "no wait on a write picked in G")
    drain();
  endtask

  // W1 partial, R waits on it, W2 merges into W1
  task automatic case_wait_then_merge();
    int w1;
    int w2;
    int r;
    insert(1, 9, 64'h000f, w1);
    insert(0, 9, '0, r);
    insert(1, 9, 64'hf000, w2);
    `CHECK(wbuf_merge && w2 == w1, "merge into the write a read waits on")
    tick(2);
    `CHECK(!wr_wait_rd && rd_wait_wr, "merge adds no wait on the older read")
    drain(300);
    `CHECK(!rdq_valid[r], "read waiting on a merged write completes")
  endtask

  // DR-2: re-read of lines just written while write picks are held back
  task automatic case_reread(int count);
    int forwards_before = forwards_seen;
    hold_write_picks = 1;
    random_picks = 1;
    for (int i = 0; i < count; i++) begin
      grant(1, 10 + i, '1, 3, i);
      tick();
    end
    for (int i = 0; i < count; i++) grant(0, 10 + i, '0, 0, i);
    tick(3);
    `CHECK(forwards_seen - forwards_before == count, "every re-read is forwarded")
    hold_write_picks = 0;
    drain();
  endtask

  task automatic case_internal();
    dir_int_req   = make_req(0, 12, '0, 7, 0);
    dir_int_valid = 1;
    dir_internal  = 1;
    grant(0, 13, '0, 0, 1);
    `CHECK(grant_valid && int_valid && !int_ready, "grant has priority over the internal port")
    tick();
    `CHECK(int_ready, "internal port ready without a grant")
    dir_int_valid = 0;
    tick();
    `CHECK(new_read_entry() >= RD_OPEN, "internal read uses a reserved entry")
    dir_internal = 0;
    drain();
  endtask

  // RANDOM PHASES
  task automatic run_random(int cycles);
    random_grants = 1;
    random_picks = 1;
    random_rows = 1;
    random_internal = ECC_PRESENT != 0;
    tick(cycles);
    random_grants   = 0;
    random_internal = 0;
    tick(2);
    drain(4000);
    random_rows = 0;
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ecc_mode = $test$plusargs("ecc_on");
    if (ecc_mode && ECC_PRESENT == 0) $fatal(1, "TEST FAILED: +ecc_on needs ECC_PRESENT");
    ecc_on = ecc_mode;
    no_scrub = $test$plusargs("no_scrub");
    void'($value$plusargs("trace_line=%d", trace_line));
    if ($test$plusargs("full_words")) full_percent = 100;
    rd_age_cap = RD_CAP;
    wr_age_cap = WR_CAP;
    for (int n = 0; n < NL; n++) memory[n] = {16{$urandom()}};
    do_reset = 1;
    tick(4);
    do_reset = 0;
    tick(2);

    // The directed cases assume ECC off, where partial words merge
    if (!ecc_mode) begin
      case_forward();
      case_partial_wait();
      case_merge();
      case_hold_waw();
      case_war();
      case_other_lines();
      case_merge_race(0);
      case_merge_race(1);
      case_wait_then_merge();
      case_reread(16);
      case_forward_race(0);
      case_forward_race(1);
      case_wait_race();
      case_war_race();
      if (ECC_PRESENT) case_waw_race();
      if (ECC_PRESENT) case_internal();
      expect_memory();
    end else begin
      // Whole-word writes merge with ECC on, so a lost merge must pin its
      // check bytes in G + 1 like any other new write
      case_merge_race(0);
      case_merge_race(1);
      expect_memory();
    end

    // Random traffic with backpressure and datapath delays
    run_random(15000);
    expect_memory();
    dp_delay_max  = 1;
    write_percent = 60;
    if (!$test$plusargs("full_words")) full_percent = 20;
    run_random(10000);
    expect_memory();

    // Reset in mid-traffic, then a read in the first cycle after reset
    dp_delay_max  = 6;
    random_grants = 1;
    random_picks  = 1;
    random_rows   = 1;
    tick(500);
    random_grants = 0;
    random_picks = 0;
    random_rows = 0;
    do_reset = 1;
    tick(3);
    `CHECK(!rst_n && rdq_count == 0 && wrq_count == 0 && !wbuf_valid && !fwd_valid,
           "state cleared in reset")
    do_reset = 0;
    grant(0, 14, '0, 1, 9);
    `CHECK(rst_n && grant_valid, "grant in the first cycle after reset")
    tick();
    `CHECK(new_read_entry() >= 0 && rdq_count == 1 && rdq_ready[new_read_entry()],
           "first read after reset inserted")
    drain();
    run_random(2000);
    expect_memory();

    `CHECK(forwards_seen > 20 && merges_seen > 20 && (races_seen >= 2 || ecc_mode),
           "random run reached forwards and merges");
    $display("checks %0d, forwards %0d, merges %0d, merge races %0d, read races %0d, order checks %0d",
             checks, forwards_seen, merges_seen, races_seen, read_races_seen, order_checks);
    if (ecc_mode) begin
      $display("ECC: fills %0d, fill waits %0d (%0d on a picked fill), read-modify-write reads %0d, scrubs kept %0d dropped %0d, check-byte write-backs %0d, blocked cycles %0d, scrub write-backs capped at insert %0d",
               fills_taken, fill_waits, late_fill_reads, rmw_reads, scrubs_kept, scrubs_dropped, check_writebacks,
               block_cycles, scrub_capped);
      `CHECK(fills_taken > 20 && fill_waits > 20 && late_fill_reads > 2 && rmw_reads > 20 && scrubs_kept > 2 &&
             scrubs_dropped > 2 && check_writebacks > 20 && block_cycles > 50,
             "ECC run reached fills, read-modify-writes, scrubs, write-backs and blocks")
    end
    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
