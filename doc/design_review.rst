Design review of the plan
=========================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case
and the plan was fixed. A second set of cases was later found by reading the
plan and the requirements (rows SR-1 to SR-6). The last column names the
test or run that covers each row, or says what is not built yet.

========  ==============================  ========  ===============================  ==============================
id        failing case                    severity  fix                              covered by
========  ==============================  ========  ===============================  ==============================
DR-1      A pick is placed one cycle      high      A pick counts as issued when     sched_unit, bank_unit, top_dr1; make model (OLD_PICK)
          after it is registered, and                registered. Bank flags are
          the next pick is made from                 exact for the placement cycle.
          flags that do not know it:                 The scheduler masks the
          two RDs 2 ticks apart, ACT to              previous pick's bank,
          a just-opened bank, RD to a                rank-wide picks, ACT after ACT
          bank closed one cycle before.              and column after column. ACT
                                                     fills its cycle. kmc_bank
                                                     asserts every pick is legal.
DR-2      A forwarded read has no entry   high      A forwarded read takes a read    cmdq_full, unit_dp, top_dr2; make model (OLD_FORWARD)
          and no return slot, and the                entry and holds the write
          write's slot is reused before              entry until both beats are
          the forward reads it.                      read. PHY data has priority on
                                                     the return path.
DR-3      A merge into a write entry      high      A merge sets merge-pending,      cmdq_full, top_dr3; make model (OLD_MERGE)
          picked in the same cycle                   which keeps the entry from
          lands after the slot was sent              being picked until the merged
          to the PHY.                                beats are written. An entry
                                                     picked in the same cycle as
                                                     the insert compare counts as
                                                     issued.
DR-4      A narrow write below the        high      Direction also switches on an    sched_unit, top_dr4
          watermark never issues under               age cap of either kind and
          streaming reads while a read               when a queued request waits on
          waits on it.                               one of the other kind. A
                                                     capped ready row hit is
                                                     pickable in either direction.
DR-5      Urgent refresh blocks only      high      Urgent refresh blocks ACT and    sched_unit, top_dr5
          ACTs, and a stream of row                  column picks to its target and
          hits keeps tRTP from expiring.             forces PRE.
DR-6      Debt cleared at SRE skips       high      Debt and ages freeze from SRE    not built yet (kmc_pwr)
          refreshes owed before                      to SRX.
          self-refresh.
DR-7      Per-bank debt counters each     high      Per-rank debt in commands of     unit_ref, top_dr7_pb, top_dr7_p2b
          grew every tREFIpb, so every               the granularity and a rotation
          bank went urgent at once.                  pointer.
DR-8      Pull-in then postponement       high      Per-target age on the MR4        unit_ref, top_dr8
          gives a gap of L + P                       scaled tick, urgent at debt P
          intervals, beyond the                      or age P, deadline at P + 1.
          deadline.
DR-9      ECC requests cannot be          high      Four read and four write         not built yet (kmc_ecc)
          inserted when every entry                  entries reserved for kmc_ecc.
          waits on them.
DR-10     A scrub write-back overwrites   high      Drop the write-back when a       make model (OLD_SCRUB_DROP); kmc_ecc not built yet
          a newer write.                             newer write to the line was
                                                     inserted.
DR-11     One valid bit per 8-byte        high      Valid and dirty bit per check    not built yet (kmc_ecc)
          group of check bytes writes                byte.
          back stale bytes.
DR-12     A poisoned word is hidden by    high      Poison bit per word in the       not built yet (kmc_ecc)
          a later forward or merge.                  write entry and slot.
DR-13     After traffic a bank stays      medium    Idle-close timer, and power-     sched_unit, top_latency; power-down exit not built yet (kmc_pwr)
          open or the rank is in                     down exit on ARVALID or
          power-down, so AR to ACT                   AWVALID.
          takes 11 to 17 cycles.
DR-14     A burst crossing an ECC hole    medium    Decode errors are decided per    axi_port_full, top_dr14, top_decerr
          cannot be answered DECERR                  line.
          with no access.
DR-15     Counters of the old timing      medium    The swap waits until every       bank_unit (swap under traffic); the switch sequencer is not built yet (kmc_pwr)
          set still run after the swap.              counter has expired.
SR-1      A scrub write-back is kept      high      Drop the write-back when a       make model (OLD_SCRUB_DROP); kmc_ecc not built yet
          for a write inserted while                 write to the line was inserted
          the scrub read was queued.                 after the scrub read entered
                                                     the read CAM.
SR-2      An older read is decoded with   high      Keep new check bytes with the    make model (OLD_CHECK_UPDATE); kmc_ecc not built yet
          the check bytes of a younger               write entry and update the
          write.                                     cache after older reads of the
                                                     line were decoded.
SR-3      Refresh ages in ticks are       high      Ages in refresh intervals and    unit_ref (ages in intervals); the switch is not built yet (kmc_pwr)
          wrong after a frequency                    interval phase, not in ticks.
          switch.
SR-4      Read-modify-write reads take    high      One read entry for ECC-line      make model (SHARED_RESERVE); kmc_ecc not built yet
          every reserved entry and                   reads alone and one write entry
          block the fills they need.                 for write-backs alone.
SR-5      A write merged behind a read    high      A merged entry keeps its age     cmdq_full; make model (NAIVE_MERGE_WAIT)
          that waits on it deadlocks                 and a merge adds no wait on
          the line.                                  reads.
SR-6      A per-bank refresh pick is      high      After a per-bank or per-2-bank   sched_unit
          followed in the blind cycle                refresh pick, ACT and refresh
          by an ACT to another bank of               to the rank are masked, and
          the rank.                                  after an ACT refresh is masked.
========  ==============================  ========  ===============================  ==============================
