// Command queue as the scheduler sees it: entries with rank, bank, row,
// row-hit bits kept from the row picks, age order, caps and waits.

class kmc_queue_model;
    localparam int RDQ = `KMC_RDQ_DEPTH;
    localparam int WRQ = `KMC_WRQ_DEPTH;
    localparam int NR = `KMC_RANKS;
    localparam int NBR = `KMC_BANKS;

    typedef struct {
        bit valid;
        bit urgent;
        bit capped;
        int rank;
        int bank;
        int row;
        int lcol;
        int ctag;
        longint seq;
        longint born;
        longint capped_at;  // cycle the cap was reached
        longint capped_load;  // interference ticks counted when the cap was reached
        int wait_on;  // entry of the other queue it waits for, or -1
        bit unreported;  // wait not in rd_wait_wr or wr_wait_rd, as a read-modify-write wait
        bit held;  // never ready, as a forwarded read until it leaves without a column command
    } entry_t;

    entry_t rd[RDQ];
    entry_t wr[WRQ];
    bit open[NR][NBR];
    int open_row[NR][NBR];
    longint seq = 0;
    int rd_cap = 0;
    int wr_cap = 0;
    longint issued = 0;
    longint oldest_wait = 0;
    longint capped_wait = 0;  // longest wait of an entry from its cap to its column pick
    longint load = 0;  // ticks of refresh, maintenance, MR4 polls and traffic hold so far
    longint capped_margin = -1;  // least margin to the capped wait bound, in cycles
    int wait_limit = 3000;
    bit rd_new[RDQ];  // entries the scheduler has not looked up yet
    bit wr_new[WRQ];

    function void reset();
        foreach (rd[i]) rd[i].valid = 0;
        foreach (wr[i]) wr[i].valid = 0;
        for (int r = 0; r < NR; r++) for (int b = 0; b < NBR; b++) open[r][b] = 0;
    endfunction

    function int free_index(bit write);
        if (write) begin
            foreach (wr[i]) if (!wr[i].valid) return i;
        end else begin
            foreach (rd[i]) if (!rd[i].valid) return i;
        end
        return -1;
    endfunction

    function int count(bit write);
        int n = 0;
        if (write) begin
            foreach (wr[i]) n += wr[i].valid;
        end else begin
            foreach (rd[i]) n += rd[i].valid;
        end
        return n;
    endfunction

    function int insert(bit write, int rank, int bank, int row, bit urgent, longint now, int wait_on = -1,
                        bit unreported = 0, int slot = -1);
        int index = free_index(write);
        entry_t e;
        if (slot >= 0) index = (write ? wr[slot].valid : rd[slot].valid) ? -1 : slot;
        if (index < 0) return -1;
        e.valid = 1;
        e.urgent = urgent;
        e.capped = 0;
        e.rank = rank;
        e.bank = bank;
        e.row = row;
        e.lcol = $urandom_range(0, 31);
        e.ctag = write ? index : $urandom_range(0, 127);
        e.seq = seq++;
        e.born = now;
        e.capped_at = now;
        e.capped_load = load;
        e.wait_on = wait_on;
        e.unreported = unreported;
        e.held = 0;
        if (write) wr[index] = e;
        else rd[index] = e;
        return index;
    endfunction

    // Row picks in the pick register update the open rows at the end of the cycle
    function void row_pick(int kind, int rank, int bank, int row);
        case (kind)
            `KMC_CMD_ACT: begin
                open[rank][bank] = 1;
                open_row[rank][bank] = row;
            end
            `KMC_CMD_PRE: open[rank][bank] = 0;
            `KMC_CMD_PREA, `KMC_CMD_REFAB: for (int b = 0; b < NBR; b++) open[rank][b] = 0;
            default: ;
        endcase
    endfunction

    function string col_pick(bit write, int index, int rank, int bank, int lcol, int ctag, longint now);
        entry_t e = write ? wr[index] : rd[index];
        if (!e.valid) return "column pick of an empty entry";
        if (!ready(write, index)) return "column pick of an entry that is not ready";
        if (!hit(e)) return "column pick of a row miss";
        if (e.rank != rank || e.bank != bank || e.lcol != lcol) return "column pick fields differ from the entry";
        if (ctag != (write ? index : e.ctag)) return "column tag differs from the entry";
        if (write) wr[index].valid = 0;
        else rd[index].valid = 0;
        issued++;
        if (now - e.born > oldest_wait) oldest_wait = now - e.born;
        if (e.capped && now - e.capped_at > capped_wait) capped_wait = now - e.capped_at;
        if (e.capped && entry_cycles > 0 && (capped_margin < 0 || capped_limit(e) - now < capped_margin))
            capped_margin = capped_limit(e) - now;
        return "";
    endfunction

    function bit hit(entry_t e);
        return open[e.rank][e.bank] && open_row[e.rank][e.bank] == e.row;
    endfunction

    function bit ready(bit write, int index);
        int other = write ? wr[index].wait_on : rd[index].wait_on;
        if (write ? wr[index].held : rd[index].held) return 0;
        if (other < 0) return 1;
        return write ? !rd[other].valid : !wr[other].valid;
    endfunction

    function void age(longint now);
        foreach (rd[i])
            if (rd[i].valid && !rd[i].capped && rd_cap != 0 && now - rd[i].born >= rd_cap) begin
                rd[i].capped = 1;
                rd[i].capped_at = now;
                rd[i].capped_load = load;
            end
        foreach (wr[i])
            if (wr[i].valid && !wr[i].capped && wr_cap != 0 && now - wr[i].born >= wr_cap) begin
                wr[i].capped = 1;
                wr[i].capped_at = now;
                wr[i].capped_load = load;
            end
    endfunction

    // Entries that waited past a limit, for the report of the watchdog
    function void show_waiting(longint now, int limit);
        foreach (rd[i])
            if (rd[i].valid && now - rd[i].born > limit)
                $display("  read %0d rank %0d bank %0d row %0d capped %0d hit %0d ready %0d", i, rd[i].rank, rd[i].bank,
                         rd[i].row, rd[i].capped, hit(rd[i]), ready(0, i));
        foreach (wr[i])
            if (wr[i].valid && now - wr[i].born > limit)
                $display("  write %0d rank %0d bank %0d row %0d capped %0d hit %0d ready %0d", i, wr[i].rank, wr[i].bank,
                         wr[i].row, wr[i].capped, hit(wr[i]), ready(1, i));
    endfunction

    // Oldest uncapped entry still waiting, for the watchdog
    function longint stalled(longint now);
        longint worst = 0;
        foreach (rd[i]) if (rd[i].valid && !rd[i].capped && now - rd[i].born > worst) worst = now - rd[i].born;
        foreach (wr[i]) if (wr[i].valid && !wr[i].capped && now - wr[i].born > worst) worst = now - wr[i].born;
        return worst;
    endfunction

    // CAPPED WAIT BOUND
    // A capped entry is placed within RDQ + WRQ entry times of its cap, plus
    // half the interference ticks counted since then (ticks are half cycles).
    int entry_cycles = 0;  // entry time of the timing set in force, 0 leaves capped entries unchecked

    function longint capped_limit(entry_t e);
        return e.capped_at + (RDQ + WRQ) * entry_cycles + (load - e.capped_load + 1) / 2;
    endfunction

    // Capped entry past its bound, as "read 3" or "write 5", or ""
    function string overdue(longint now);
        if (entry_cycles == 0) return "";
        foreach (rd[i]) if (rd[i].valid && rd[i].capped && now > capped_limit(rd[i])) return $sformatf("read %0d", i);
        foreach (wr[i]) if (wr[i].valid && wr[i].capped && now > capped_limit(wr[i])) return $sformatf("write %0d", i);
        return "";
    endfunction

    function bit busy(int rank, int bank);
        foreach (rd[i]) if (rd[i].valid && rd[i].rank == rank && rd[i].bank == bank) return 1;
        foreach (wr[i]) if (wr[i].valid && wr[i].rank == rank && wr[i].bank == bank) return 1;
        return 0;
    endfunction

    // A ready capped row miss keeps row hits off its bank once no ready capped hit is left there
    function bit cap_block(int rank, int bank);
        bit miss = 0, capped_hit = 0;
        foreach (rd[i])
            if (rd[i].valid && rd[i].capped && ready(0, i) && rd[i].rank == rank && rd[i].bank == bank) begin
                if (hit(rd[i])) capped_hit = 1;
                else miss = 1;
            end
        foreach (wr[i])
            if (wr[i].valid && wr[i].capped && ready(1, i) && wr[i].rank == rank && wr[i].bank == bank) begin
                if (hit(wr[i])) capped_hit = 1;
                else miss = 1;
            end
        return miss && !capped_hit;
    endfunction

    // Column pick expected from one queue, or -1
    function int best(bit write, kmc_pick_rules rules, bit blocked[NR][NBR]);
        int winner = -1;
        int size = write ? WRQ : RDQ;
        for (int i = 0; i < size; i++) begin
            entry_t e = write ? wr[i] : rd[i];
            if (!e.valid || !ready(write, i) || !hit(e) || blocked[e.rank][e.bank]) continue;
            if (write ? wr_new[i] : rd_new[i]) continue;
            if (!rules.col_allowed(write ? `KMC_CMD_WR : `KMC_CMD_RD, e.rank, e.bank)) continue;
            if (winner < 0 || beats(write, i, winner)) winner = i;
        end
        return winner;
    endfunction

    // Key of the age order: capped, then urgent, then older
    function bit beats(bit write, int j, int i);
        entry_t a = write ? wr[j] : rd[j];
        entry_t b = write ? wr[i] : rd[i];
        int key_a = 2 * a.capped + a.urgent;
        int key_b = 2 * b.capped + b.urgent;
        if (key_a != key_b) return key_a > key_b;
        return a.seq < b.seq;
    endfunction
endclass

// Flattened queue state as kmc_cmdq presents it
class kmc_queue_image;
    localparam int RDQ = `KMC_RDQ_DEPTH;
    localparam int WRQ = `KMC_WRQ_DEPTH;
    localparam int NB = `KMC_RANKS * `KMC_BANKS;

    logic [RDQ-1:0] rd_valid, rd_ready, rd_hit, rd_urgent, rd_capped;
    logic [RDQ*`KMC_RANK_W-1:0] rd_rank;
    logic [RDQ*`KMC_BANK_W-1:0] rd_bank;
    logic [RDQ*`KMC_ROW_W-1:0] rd_row;
    logic [RDQ*`KMC_LCOL_W-1:0] rd_lcol;
    logic [RDQ*`KMC_CTAG_W-1:0] rd_ctag;
    logic [RDQ*RDQ-1:0] rd_older;
    logic [WRQ-1:0] wr_valid, wr_ready, wr_hit, wr_urgent, wr_capped;
    logic [WRQ*`KMC_RANK_W-1:0] wr_rank;
    logic [WRQ*`KMC_BANK_W-1:0] wr_bank;
    logic [WRQ*`KMC_ROW_W-1:0] wr_row;
    logic [WRQ*`KMC_LCOL_W-1:0] wr_lcol;
    logic [WRQ*WRQ-1:0] wr_older;
    logic [`KMC_RDQ_IDX_W:0] rd_count;
    logic [`KMC_WRQ_IDX_W:0] wr_count;
    logic rd_wait_wr, wr_wait_rd;
    logic [NB-1:0] busy;

    function void take(kmc_queue_model q);
        rd_wait_wr = 0;
        wr_wait_rd = 0;
        busy = '0;
        for (int i = 0; i < RDQ; i++) begin
            rd_valid[i] = q.rd[i].valid;
            rd_ready[i] = q.rd[i].valid && q.ready(0, i);
            rd_hit[i] = q.rd[i].valid && q.hit(q.rd[i]);
            rd_urgent[i] = q.rd[i].urgent;
            rd_capped[i] = q.rd[i].valid && q.rd[i].capped;
            rd_rank[i*`KMC_RANK_W+:`KMC_RANK_W] = q.rd[i].rank;
            rd_bank[i*`KMC_BANK_W+:`KMC_BANK_W] = q.rd[i].bank;
            rd_row[i*`KMC_ROW_W+:`KMC_ROW_W] = q.rd[i].row;
            rd_lcol[i*`KMC_LCOL_W+:`KMC_LCOL_W] = q.rd[i].lcol;
            rd_ctag[i*`KMC_CTAG_W+:`KMC_CTAG_W] = q.rd[i].ctag;
            for (int j = 0; j < RDQ; j++)
                rd_older[i*RDQ+j] = q.rd[i].valid && q.rd[j].valid && q.rd[j].seq < q.rd[i].seq;
            if (q.rd[i].valid) begin
                busy[q.rd[i].rank*`KMC_BANKS+q.rd[i].bank] = 1;
                if (!rd_ready[i] && !q.rd[i].unreported) rd_wait_wr = 1;
            end
        end
        for (int i = 0; i < WRQ; i++) begin
            wr_valid[i] = q.wr[i].valid;
            wr_ready[i] = q.wr[i].valid && q.ready(1, i);
            wr_hit[i] = q.wr[i].valid && q.hit(q.wr[i]);
            wr_urgent[i] = q.wr[i].urgent;
            wr_capped[i] = q.wr[i].valid && q.wr[i].capped;
            wr_rank[i*`KMC_RANK_W+:`KMC_RANK_W] = q.wr[i].rank;
            wr_bank[i*`KMC_BANK_W+:`KMC_BANK_W] = q.wr[i].bank;
            wr_row[i*`KMC_ROW_W+:`KMC_ROW_W] = q.wr[i].row;
            wr_lcol[i*`KMC_LCOL_W+:`KMC_LCOL_W] = q.wr[i].lcol;
            for (int j = 0; j < WRQ; j++)
                wr_older[i*WRQ+j] = q.wr[i].valid && q.wr[j].valid && q.wr[j].seq < q.wr[i].seq;
            if (q.wr[i].valid) begin
                busy[q.wr[i].rank*`KMC_BANKS+q.wr[i].bank] = 1;
                if (!wr_ready[i] && !q.wr[i].unreported) wr_wait_rd = 1;
            end
        end
        rd_count = q.count(0);
        wr_count = q.count(1);
    endfunction
endclass
