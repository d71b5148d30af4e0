Design review of the plan
=========================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case
and the plan was fixed. A second set of cases was later found by reading the
plan and the requirements (rows SR-1 to SR-6). Rows ER-1 and ER-2 come
from the same kind of review of three later changes: the check-byte lookup
taken a cycle before the grant, the swap held until every bank is closed,
and one postponed-refresh event per rank. Rows ER-3 and ER-4 come from the
review of the pipelined scheduler pick. Rows ER-5 to ER-7 come from the
review of two later changes: refresh paid by REFab once a switch or a
training job has closed a rank, and the order of capped entries across the
two queues. Row ER-8 was found by top-level tests after the design was
built. The last column names the
test or run that covers each row. A test listed in the README's known issues
does not pass yet, and the row says so.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A pick is placed one cycle after it is registered, and the next pick
       is made from flags that do not know it: two RDs 2 ticks apart, ACT to
       a just-opened bank, RD to a bank closed one cycle before.
     - high
     - A pick counts as issued when registered. Bank flags are exact for
       the placement cycle. The scheduler masks the previous pick's bank,
       rank-wide picks, ACT after ACT and column after column. ACT fills its
       cycle. kmc_bank asserts every pick is legal.
     - sched_unit, bank_unit, formal-kmc_sched, top_dr1, top_pick_hazards,
       top_trace_faw; make model (OLD_PICK)
   * - DR-2
     - A forwarded read has no entry and no return slot, and the write's
       slot is reused before the forward reads it.
     - high
     - A forwarded read takes a read entry and holds the write entry until
       both beats are read. PHY data has priority on the return path.
     - cmdq_full, unit_dp, top_dr2; make model (OLD_FORWARD)
   * - DR-3
     - A merge into a write entry picked in the same cycle lands after the
       slot was sent to the PHY.
     - high
     - A merge sets merge-pending, which keeps the entry from being picked
       until the merged beats are written. An entry picked in the same cycle
       as the insert compare counts as issued.
     - cmdq_full, top_dr3; make model (OLD_MERGE)
   * - DR-4
     - A narrow write below the watermark never issues under streaming reads
       while a read waits on it.
     - high
     - Direction also switches on an age cap of either kind and when a
       queued request waits on one of the other kind. A capped ready row hit
       is pickable in either direction.
     - sched_unit, top_dr4
   * - DR-5
     - Urgent refresh blocks only ACTs, and a stream of row hits keeps tRTP
       from expiring.
     - high
     - Urgent refresh blocks ACT and column picks to its target and forces
       PRE.
     - sched_unit, top_dr5
   * - DR-6
     - Debt cleared at SRE skips refreshes owed before self-refresh.
     - high
     - Debt and ages freeze from SRE to SRX.
     - unit_ref, pwr_unit, top_sr3, top_switch_ref_postponed
   * - DR-7
     - Per-bank debt counters each grew every tREFIpb, so every bank went
       urgent at once.
     - high
     - Per-rank debt in commands of the granularity and a rotation pointer.
     - unit_ref, top_dr7_pb, top_dr7_p2b
   * - DR-8
     - Pull-in then postponement gives a gap of L + P intervals, beyond the
       deadline.
     - high
     - Per-target age on the MR4 scaled tick, urgent at debt P or age P,
       deadline at P + 1.
     - unit_ref, top_dr8
   * - DR-9
     - ECC requests cannot be inserted when every entry waits on them.
     - high
     - Four read and four write entries reserved for kmc_ecc.
     - unit_ecc_cache, top_dr9
   * - DR-10
     - A scrub write-back overwrites a newer write.
     - high
     - Drop the write-back when a newer write to the line was inserted.
     - top_dr10; make model (OLD_SCRUB_DROP)
   * - DR-11
     - One valid bit per 8-byte group of check bytes writes back stale
       bytes.
     - high
     - Valid and dirty bit per check byte.
     - unit_ecc_cache, top_dr11
   * - DR-12
     - A poisoned word is hidden by a later forward or merge.
     - high
     - Poison bit per word in the write entry and slot. Partial-word writes
       never merge, and a read is forwarded from an entry with a
       read-modify-write only after its merge, with SLVERR on a beat that
       holds a poisoned word.
     - unit_ecc_code, top_ecc_rmw_double, top_ecc_errors, top_forward_poison,
       top_forward_poison_2
   * - DR-13
     - After traffic a bank stays open or the rank is in power-down, so AR
       to ACT takes 11 to 17 cycles.
     - medium
     - Idle-close timer, and power-down exit on ARVALID or AWVALID.
     - sched_unit, top_latency, top_latency_pd (10 cycles from power-down,
       reported beside the 6-cycle idle figure)
   * - DR-14
     - A burst crossing an ECC hole cannot be answered DECERR with no
       access.
     - medium
     - Decode errors are decided per line.
     - axi_port_full, top_dr14, top_decerr
   * - DR-15
     - Counters of the old timing set still run after the swap.
     - medium
     - The swap waits until every counter has expired.
     - bank_unit, pwr_unit, formal-kmc_bank, top_dr15
   * - SR-1
     - A scrub write-back is kept for a write inserted while the scrub read
       was queued.
     - high
     - Drop the write-back when a write to the line was inserted after the
       scrub read entered the read CAM.
     - top_sr1, top_sr1_aimed; make model (OLD_SCRUB_DROP)
   * - SR-2
     - An older read is decoded with the check bytes of a younger write.
     - high
     - Keep new check bytes with the write entry and update the cache after
       every read issued before the write has looked up its check bytes.
     - top_sr2; make model (OLD_CHECK_UPDATE)
   * - SR-3
     - Refresh ages in ticks are wrong after a frequency switch.
     - high
     - Ages in refresh intervals and interval phase, not in ticks, carried
       over at the swap when the granularity changes.
     - unit_ref, top_sr3, top_switch_live
   * - SR-4
     - Read-modify-write reads take every reserved entry and block the
       fills they need.
     - high
     - One read entry for ECC-line reads alone and one write entry for
       write-backs alone.
     - unit_ecc_cache, top_sr4; make model (SHARED_RESERVE)
   * - SR-5
     - A write merged behind a read that waits on it deadlocks the line.
     - high
     - A merged entry keeps its age and a merge adds no wait on reads.
     - cmdq_full; make model (NAIVE_MERGE_WAIT)
   * - SR-6
     - A per-bank refresh pick is followed in the blind cycle by an ACT to
       another bank of the rank.
     - high
     - After a per-bank or per-2-bank refresh pick, ACT and refresh to the
       rank are masked, and after an ACT refresh is masked.
     - sched_unit, top_trace_pbr2act
   * - ER-1
     - With the check-byte lookup taken a cycle before the grant, two reads
       of one cold check-byte line in consecutive grants insert one fill,
       while the specification asked for a fill until one had issued.
     - low
     - No change to the design. The specification now says that a read
       inserts a fill only when none of that cache entry is queued or
       picked, and waits only for a queued one.
     - unit_ecc_cache (back-to-back reads of one check-byte line),
       top_er1 (one check-byte read on the PHY per cold line)
   * - ER-2
     - A refresh interval and a refresh of the same rank in one cycle at
       debt 1 count as postponed, an outcome the specification did not
       state.
     - low
     - No change to the design. The specification now judges both by the
       debt at the start of the cycle.
     - top_er2 and top_er2_2 (postponed and pull-in counts against the
       debt at the start of each cycle), unit_ref
   * - ER-3
     - With the masks of DR-1 held for two cycles of picks, a column pick
       masks the column picks of the next two cycles, and a row hit to the
       bank of a pick waits two cycles as well. Sequential 64-byte reads then
       get one RD every third cycle, so the data bus is busy at most 2/3 of
       the time (66.7%) against the 90% target, and the 65% random-read
       target keeps less than two points for refresh and turnarounds.
     - high
     - Keep the column spacing exact. Each entry looks up the values that
       the flags of kmc_bank take at the next edge (``*_ok_next``), which
       already include the command placed in the lookup cycle. The lookup
       is therefore exact for the pick cycle, and only the one pick in the
       register is masked, for one cycle, as in DR-1. No mask is held for
       a second cycle.
     - top_perf_seq, top_perf_random, top_perf_mix and their ``_ab`` and
       ``_ecc`` variants (utilization against the targets)
   * - ER-4
     - The plan does not say which flags an entry has in its first cycle
       when it takes no bypass, because its own lookup comes a cycle later.
       If the flag register still holds the lookup of the previous entry in
       that slot, the pick acts on it. Read entry 5 to bank 3 (open, row
       hit) is picked and freed. A read of bank 7 row 0x22 then takes entry
       5 while bank 7 is open on row 0x30 with other entries queued. In its
       first cycle entry 5 shows the old row hit, and RD to bank 7 reads
       row 0x30 and returns its data with OKAY. With bank 7 closed the RD is
       illegal.
     - high
     - An entry is a candidate only when the previous cycle presented it
       valid with the same rank and bank, so an entry that takes no bypass
       is not pickable before its own lookup. The row hit is never looked
       up and comes from kmc_cmdq in the pick cycle. A slot taken again by
       an entry of the same bank keeps flags that are exact for that bank.
     - sched_unit (a held read of open bank 3 leaves its slot, and in the
       same cycle a row hit to bank 7 within tRCD of its ACT takes it),
       top_pick_hazards, top_pick_hazards_2, top_pick_hazards_single and
       top_pick_hazards_single_2 (a row miss sent as a row hit to another
       bank frees its entry)
   * - ER-5
     - kmc_ref moves a rank between its rotation and REFab payment while
       a refresh request is shown. A REFpb request of bank 9 is up when
       the close of a switch turns the rank to payment, and kmc_sched grants
       it in that cycle. The PHY gets REFpb to bank 9 while kmc_ref takes 16
       off the debt and restarts the age of every bank, so 15 banks count as
       refreshed and can pass their deadline unseen.
     - high
     - The payment mode follows the close only after the rank's request
       has been low for two cycles, and a REFab request also skips the
       cycle after its grant. Every grant therefore answers a request of
       the mode and command type in force, even from a scheduler that
       grants a cycle late.
     - unit_ref (payment in all three granularities), formal-kmc_ref (a
       paying rank requests urgent REFab to bank 0), top_set1_refresh,
       top_switch_debt
   * - ER-6
     - Per-2-bank refresh with P = 1 and debt +31 when a switch starts. The
       close pays with REFab until no refresh of the rank is urgent, which
       takes four REFabs of tRFCab each, about 644 cycles against the
       600-cycle target.
     - medium
     - The granularity conversion keeps refresh time. A rank enters
       self-refresh with its rotation target below the age limit, so the
       conversion gives debt of at most P + 1, and +31 is reached only by
       ages past their limit. Debt far above P
       under all-bank refresh is still paid one tRFCab per REFab, as
       listed in the README's known issues.
     - unit_ref (case equal), top_refresh_switch_ab_late, top_switch_debt
   * - ER-7
     - Both queues hold capped entries that are ready, and the column
       direction alternates between them. A capped read waits while capped
       writes of a write stream keep arriving and win every other turn, with
       no bound (4,619 cycles in sched_unit at seed 4).
     - high
     - Each entry is stamped when it is capped, and the queue whose oldest
       capped entry is older takes the direction and both picks. The
       specification states the longest wait from the queue depths and
       the timing set.
     - sched_unit (its directed case of capped reads beside a capped
       write stream fails without the capped order), and sched_unit_4,
       sched_unit_7, sched_unit_16, sched_unit_23, sched_unit_24,
       sched_unit_37 and sched_unit_39, which check every capped wait
       against the bound
   * - ER-8
     - A switch pre routine sends MRWs to both ranks in turn, each rank
       every tMRW, while the refresh of rank 0 turns urgent. A REFAB needs
       tMRD after an MRW of its rank, which is longer than tMRW, and the
       maintenance path wins the row pick, so the next MRW is always legal
       first and the banks of rank 0 reach the refresh deadline while the
       routine runs. A close PREA to a rank that urgent refresh has already
       closed does the same to one REFAB, which then waits tRPab more.
     - high
     - Every maintenance command but PDX and SRX waits while a refresh of
       its rank is urgent or due, also in the cycle after a refresh grant.
       PDX and SRX pass, because the refresh needs the rank awake. kmc_pwr
       decides an idle entry only for a rank that is ready for its PREA,
       loads no command but PDX and SRX for a rank whose refresh is due and
       withdraws one that waits behind such a refresh, so the PDX of the
       other rank is never kept behind it.
     - sched_unit (its MRW string beside urgent per-bank refresh fails
       without the hold in the cycle after a grant), pwr_unit,
       formal-kmc_pwr_channel (``yield_withdrawn``, ``load_not_due``),
       formal-kmc_sched (``maint_yielded``), top_switch_long_routine,
       top_switch_long_routine_single, top_train_long_routine,
       top_switch_commit_p, top_switch_commit_p_single

Budgets
-------

The budget review recomputed the command-bus ticks of random traffic, the
ACT rates under tFAW and tRRD, bank parallelism, the reorder buffer sizes
(64 lines a channel across four ports), the one-cycle map and CAM compare,
the two-stage SEC-DED decode and the cost of a frequency switch, and found
that they fit. Two margins are thin, and a test shows each:

* Sequential reads with all-bank refresh were estimated to cap near 91.6%
  against the 90% target. top_perf_seq_ab measures them (make perf).
* The 2:1 mix needs at least 8 between wm_high and wm_low. Every
  performance test runs with 20 and 8 (top_perf_mix, top_perf_mix_ab,
  top_perf_mix_ecc).

The switch was estimated at 200 to 350 cycles against 600, and
top_switch_cost measures it.

Later changes
-------------

We worked these cases through the early check-byte lookup and found no
fault beyond ER-1:

* A pop or a reset at a FIFO head. The lookup and the grant fall in the
  same cycle H, and every head is compared again in each cycle, so the
  result used in G always belongs to the granted head. There is one reset
  for the whole block. It empties the grant register, so no result from
  before the reset is used.
* Two ports with one check-byte line in consecutive grants. The second
  compare sees the entry that the first grant takes in its cycle G, and
  ER-1 gives the fill rule.
* A fill, a fill pick or an eviction of the looked-up line in H. The
  compare uses the state at the end of H. At most one entry is taken in a
  cycle, by the grant register or by a scrub lookup, and a scrub looks up
  only in a cycle without a grant. A write pins its entry only through
  ``pin_wr_*`` in G + 1, so the choice of an entry to take in G + 1 must
  already count that pin. The rule that only unused entries are taken
  covers this, and unit_ecc_cache checks that two write misses in
  consecutive grants take two entries.
* A cache full of dirty lines. The takeable count falls by at most one a
  cycle, and ``ecc_block`` is registered, so at most two grants are in
  flight when it rises and two of the four entries are left.
* The internal request queue in the same case. It holds 8 requests, and
  ``ecc_block`` rises in the cycle after it holds more than 4. Fills of
  granted reads are the only requests that enter without a check for room,
  one a cycle, and at most two of them follow the cycle in which the count
  passes 4. Every other request waits for room, so the queue cannot
  overflow.
* A frequency switch or self-refresh entry between the lookup and the
  grant. The cache and the arbiter keep running during the hold, and the
  lookup does not depend on rank state.
* A double-bit error on a fill or a read-modify-write read. Check bytes
  carry no code of their own, so a bad fill shows as uncorrectable words
  when the data is decoded in kmc_dp, and a bad read-modify-write read is
  found at its own decode. Both come well after the lookup, and the early
  compare does not change their outcome.

For the pipelined scheduler pick we also worked ACT then RD to one bank two
cycles apart, PRE then ACT, a refresh grant in the cycle between, tFAW and
tRRD at the window edge, a write-to-read turnaround, the timing-set swap and
an entry merged, held or freed between lookup and pick. Apart from ER-3 and
ER-4 they hold. Every timing relation is a minimum distance, so a flag that
is one cycle old only delays a command, and the mask of the pick in the
register covers the one command that the flags cannot see. At a swap every bank is closed and
traffic is held for far longer than two cycles. The bypass keeps AR accept
to ACT at 6 cycles, because the new entry's flags are registered with the
entry itself. These cases assume that the readiness of an entry in the CAM
(merge-pending, holds, waits), the age caps, refresh urgency and
``traffic_hold`` are taken at the pick and not through the lookup. If any
of them moved into the lookup, DR-3 and the drain count of kmc_pwr would
need the same review again.
