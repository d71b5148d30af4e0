Design review of the plan
=========================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case
and the plan was fixed. A second set of cases was later found by reading the
plan and the requirements (rows SR-1 to SR-6). Rows ER-1 and ER-2 come
from the same kind of review of three later changes: the check-byte lookup
taken a cycle before the grant, the swap held until every bank is closed,
and one postponed-refresh event per rank. The last column names the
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
     - sched_unit, bank_unit, formal kmc_sched, top_dr1; make model
       (OLD_PICK)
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
       never merge and an entry with a read-modify-write is never forwarded
       from, so a poisoned word reaches later reads and writes only through
       DRAM.
     - unit_ecc_code, top_ecc_rmw_double, top_ecc_errors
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
     - bank_unit, pwr_unit, formal kmc_bank, top_dr15
   * - SR-1
     - A scrub write-back is kept for a write inserted while the scrub read
       was queued.
     - high
     - Drop the write-back when a write to the line was inserted after the
       scrub read entered the read CAM.
     - top_sr1; make model (OLD_SCRUB_DROP)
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
     - unit_ecc_cache (back-to-back reads of one check-byte line); no
       top-level test compares the check-byte reads on the PHY
   * - ER-2
     - A refresh interval and a refresh of the same rank in one cycle at
       debt 1 count as postponed, an outcome the specification did not
       state.
     - low
     - No change to the design. The specification now judges both by the
       debt at the start of the cycle.
     - none yet; unit_ref checks each postponed pulse against its model
       but does not aim a grant at the interval tick
