Verification trace
==================

Every top-level test runs one whole build (``build/tb_full`` or
``build/tb_single``) from its ports. AXI masters drive random and directed
traffic, firmware programs the block over APB, and one PHY model per channel
stores data and answers the training and frequency handshakes. Expected
values come from three C models over DPI: the transaction model
(``dv/model/txn.c``) predicts every R and B beat, the timed Petri net
(``dv/model/petri.c``) fires one transition for every command on the PHY,
and the SEC-DED model (``dv/model/kmc_secded.c``) gives the check byte of a
word. The checkers of ``dv/checkers`` are bound into every simulation, so
each top-level test also carries the unit assertions. Most units also have a
testbench of their own with a model of the unit, and ``make formal`` proves
the arcs of the net on four units at reduced size.

We count a test for a requirement only when one of its checks fails if the
requirement is broken, and the tables name that check. The trace was made by
reading the test bodies, checkers and models. Apart from the trace tests
(``dv/tb/kmc_tests_trace.sv``), no test was run to build it, and no fault
was injected to confirm that a named check fires. Requirements are named by
the paragraph they come from in the requirements of the project, and
behavior by its section in the interface specification.

Checks in every top-level test
------------------------------

These checks run in every top-level test, so the tables below do not repeat
them unless a test is built around one of them.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - check
     - where
     - fails on
   * - transaction model
     - ``txn.c``, called by ``kmc_axi_master``
     - an R or B beat whose data, RESP or RLAST differs from the model, a
       response with no open request of its ID, an R that is not for the
       oldest open read of its ID, a B before the last W beat
   * - timed Petri net
     - ``petri.c``, fired by ``kmc_phy_model``
     - a command that fires a disabled transition, a bank whose refresh age
       reaches P + 1 rotation intervals. A timed arc is judged by the timing
       set in force when the later command fires, so a token placed before
       a switch must meet the interval of the new set after it
   * - refresh age
     - ``kmc_refresh_age.svh`` in ``tb_top``
     - a bank whose age reaches P + 1 rotations of refresh time, counted
       exactly per tick from the PHY trace, the MR4 rate read back and the
       timing sets and REF0 written over APB, stopped from SRE to SRX and
       started at the rise of STATUS.init_done. The test stops in that
       cycle. Also an SRE while a bank of the rank is at P rotations
   * - protocol checker
     - ``kmc_protocol_chk``, one per channel
     - the same arcs as SVA (state rules and every relation of the protocol
       timing table, each judged by the set on its timing input when the
       later command issues), a PDE or SRE, or the PREA placed just before it, while
       read or write data of the channel is in flight (from a RD to RL + 1
       cycles, from a WR to WL + 1 cycles), a command of any kind while
       ``dram_reset_n`` is low (in_dram_reset, also checked in reset from
       its second cycle), and the power-down and self-refresh bounds while
       a test enables them
   * - PHY model
     - ``kmc_phy_model``
     - write data missing, extra or overlapping, read data of a line sent
       before an older write's data, a command while ``dram_reset_n`` is low
       or ``freq_req`` is high, a training or frequency handshake out of its
       rules, ``freq_req`` with a rank not in self-refresh
   * - AXI checker
     - ``kmc_axi_chk``, one per port
     - a payload that changes or drops while stalled, an unsolicited R or B,
       a wrong RLAST, a B before its data, a ready output during reset
   * - APB checker
     - ``kmc_apb_chk``, on the register port
     - a protocol rule of the driver broken (PENABLE without PSEL, a setup
       not followed by its access phase, a payload that changes), a read
       with byte strobes, PREADY low for more than one access cycle
   * - unit checkers
     - ``dv/checkers/kmc_<unit>_chk.sv`` and the property modules of
       ``dv/formal``
     - any bound assertion of a unit
   * - reset checker
     - ``kmc_reset_chk``, on the ports of the build
     - a ready output in any cycle with ``rst_n`` low, an AXI ready before
       the CTRL.init_start write, before a read of STATUS that still shows
       init_done low, or more than two cycles before the init_done
       interrupt, an APB access that does not take exactly three cycles
   * - testbench
     - ``tb_top``
     - an AXI ready before initialization or during reset, a per-bank or
       per-2-bank refresh out of rotation, a port with open transactions and
       no response for 40,000 cycles, traffic that does not drain
   * - end of test
     - ``finish_test``
     - any error of the above or of the firmware or APB driver, a missed
       metric, or no response checked at all

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - requirement
     - tests
     - check that fails
   * - kmc_axi_port: four AXI4 ports, per-ID ordering, write-data
       buffering, read reorder buffer per port
     - axi_port_full, axi_port_single, top_bursts, top_bursts_single,
       top_split_id, top_same_line, top_same_line_single
     - unit model of bursts and the channel store, transaction model on
       every beat of every burst type, size and alignment under backpressure.
       The unit tests fail when a WRAP burst whose window lies inside one
       line gives more than one read or write line request, and when a
       WRAP window of several lines, from any aligned start, gives other
       than one request per line or one decode error per line in an ECC
       hole
   * - kmc_arb: QoS classes, aging, urgency and per-port token buckets,
       reprogrammable live
     - arb_full, arb_single, top_commit_live, top_qos_live
     - unit reference model of the grant of every cycle, including the
       bucket arithmetic. top_commit_live fails when a throttled port with
       no tokens is answered, when other ports stall, or when the port does
       not resume after the commit
   * - kmc_map: programmable channel, rank, bank group, bank, row and column
       selection with XOR hashing
     - axi_port_full, axi_port_single, top_latency, every top-level test
       without ECC
     - unit map model over test configurations. At the top level only the
       default map (with hashing) is used. top_latency fails when the ACT of
       a sampled address is not on the channel, bank and row of the model,
       and a read of a never-written line fails when its fill pattern (a
       function of rank, bank, row and column) is wrong
   * - kmc_cmdq: 64-entry read CAM, 32-entry write CAM, forwarding and
       merging
     - cmdq_full, cmdq_single, top_same_line, top_dr2, top_dr3
     - unit reference of line versions, transaction model on forwarded and
       merged data
   * - kmc_sched: first-ready oldest-first, age caps, bank groups,
       watermark turnaround
     - sched_unit, sched_unit_4, sched_unit_7, sched_unit_16,
       sched_unit_23, sched_unit_24, sched_unit_37, sched_unit_39,
       formal-kmc_sched, top_dr4, top_live_cap_zero, top_pick_hazards,
       top_perf_*
     - unit queue model and pick rules, proof of pick legality, top_dr4 fails
       on a read or write not answered within 20,000 cycles. sched_unit
       drains writes that wait on an uncapped read with both caps at 0, and
       fails when a ready miss on a bank held open by waiting row hits is not
       placed within 150 cycles, in either direction. Every
       sched_unit seed checks the wait of each capped request against the
       bound of the specification, computed from the timing set in force, and
       a directed case places capped reads beside a capped write stream to
       one bank
   * - kmc_bank: every timing counter, two timing sets that swap atomically
     - bank_unit, bank_rrd_unit, formal-kmc_bank, formal-kmc_bank_col,
       formal-kmc_bank_ranks, top_switch_live, top_dr15, every top-level
       test
     - net and protocol checker on every command. The switch task fails when
       STATUS.timing_sel shows the new set before ``freq_ack`` or the old one
       after the first SRX. bank_rrd_unit fails when an ACT after an ACT, or
       a REFPB or REFP2B after the last ACT of its rank, is not placed at
       exactly the earliest tick that tRRD and the pick masks allow, for
       tRRD 0 to 16, 31, 40, 63 and 255
   * - kmc_ref: three granularities, postponement and pull-in limits,
       MR4 rate changes
     - unit_ref, formal-kmc_ref, top_refresh_ab, top_refresh_pb,
       top_refresh_p2b, top_dr7_pb, top_dr7_p2b, top_dr8, top_urgent_ranks,
       top_mr4_bound
     - unit refresh model, refresh count per rank within P + L + 2 intervals
       of elapsed time, largest gap per bank within P + 1 rotations, rotation
       order, MR4 poll on the PHY within 64 cycles of falling due
   * - kmc_ref: refresh state across initialization and granularity
       conversions
     - unit_ref (cases init, floor, part and equal), formal-kmc_ref,
       top_switch_debt
     - phase, ages and debt zero until STATUS.init_done and no refresh
       before one interval after it, a target at its age limit asked for at
       any debt (proof, and refreshed within 20 cycles at debt -L),
       converted ages and debt against the unit model and the worked cases
       of the specification, the unit deadline counted from init_done and
       carried across every conversion that follows the promise at SRE, no
       overrun after an all-bank to per-bank switch at P = 8 with a 150-cycle
       exit hold
   * - kmc_pwr: idle power-down, self-refresh, switch sequencer
     - pwr_unit, pwr_unit_single, formal-kmc_pwr_channel, top_switch_*,
       top_commit_live, top_sr_exit_switch, top_switch_pd_sr
     - unit model, PDE or SRE not right behind a PREA of the rank, a rank
       not in the expected state within 60,000 cycles, a post routine later
       than 8 cycles after the last rank is past tXSR (an urgent refresh may
       hold ``rank_ready`` low then), the switch checks below
   * - kmc_init: microcode, MRW tables, initial and periodic training
     - init_full, init_single, every boot, top_trace_switch_mrw,
       top_trace_switch_mrw_single, top_train_in_pd, top_switch_in_train,
       top_train_in_switch
     - unit routine model. Every boot fails when the init MRWs differ from
       the table of point 0 in order, rank or value, or MR4 is not read.
       top_trace_switch_mrw fails when the MRWs between a switch start and
       ``freq_req`` differ from the table of the target point
   * - kmc_ecc: SEC-DED over 64 bits, one eighth of each row, 32-entry
       check-byte cache, read-modify-write, scrubber
     - model_secded, unit_ecc_code, unit_ecc_cache, unit_ecc_scrub,
       top_ecc_errors, top_dr14, top_trace_ecc_cache, top_ecc_rmw_double,
       top_dr10, top_sr1, top_sr5, top_sr6
     - stored check byte of every audited word against the SEC-DED model,
       DECERR on line columns 28 to 31, exact counter and log values for
       injected errors, 32 fills then none for 32 check-byte lines a channel
       (top_trace_ecc_cache), every line with only correctable errors
       rewritten after a whole scrub pass (top_sr5), check bytes written
       back to their own line when two entries leave reset with its tag
       (unit_ecc_cache)
   * - kmc_dp: write and read datapaths with tag return
     - unit_dp, every top-level test
     - unit scoreboard, transaction model on every beat
   * - kmc_csr: APB registers, shadow and commit, counters, interrupts
     - csr_full, csr_single, regs_header, top_commit_live, top_irq
     - unit register model, each shadow group acting only from its COMMIT,
       counters equal to the PHY and port counts, each interrupt source
       raising ``irq`` and clearing with its W1C, the new cost in a
       SWITCH_STATUS read whose access cycle sees busy fall

Interface and builds
--------------------

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - requirement
     - tests
     - check that fails
   * - PHY command interface: two slots, the command set, write data and
       mask, read valid, training and frequency handshakes
     - every top-level test, petri-selftest, phy-model-test
     - PHY model and net on every command and data beat. phy-model-test
       fails unless the net and both checker forms flag each relation
   * - timing values, MRW sequences and training steps loaded by firmware
     - every top-level test, top_trace_switch_mrw
     - the net and checker take the programmed set, so a set not obeyed
       fails. Init and switch MRWs are compared with the tables
   * - full build (four ports, two channels, ECC) and single build (one
       port, one channel, no ECC) from one RTL
     - lint-full, lint-single, elab-full, elab-single, every test in both
       builds
     - the tests whose names end in ``_single`` run ``tb_single``

Targets
-------

Each figure is measured in its test and printed as a METRIC line. A missed
target counts as an error, so the test fails.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - target
     - tests
     - check that fails
   * - sequential 64-byte reads, at least 90% of the data bus
     - top_perf_seq, top_perf_seq_ab, top_perf_seq_ecc
     - metric ``util_seq_read`` over 100,000 cycles, refresh on
   * - random reads over all banks of both ranks, at least 65%
     - top_perf_random, top_perf_random_ab, top_perf_random_ecc
     - metric ``util_random_read``
   * - random 2:1 read/write mix, at least 55%
     - top_perf_mix, top_perf_mix_ab, top_perf_mix_ecc
     - metric ``util_mix_2to1``
   * - idle controller, at most 6 cycles from AR accept to ACT
     - top_latency, top_latency_single, top_latency_ecc, top_latency_pd
     - metrics ``idle_ar_to_act`` (``idle_ar_to_act_ecc``,
       ``idle_ar_to_act_pd_enabled`` in top_latency_ecc and
       top_latency_pd), worst of at least 8 samples free of refresh
   * - at most 4 cycles from PHY read data to the R beat, 6 with ECC
     - top_latency, top_latency_single, top_latency_ecc
     - metric ``phy_data_to_r`` and ``phy_data_to_r_ecc``
   * - frequency switch cost at most 600 cycles, traffic backpressured and
       never dropped
     - top_switch_cost, top_switch_live, top_switch_live_single
     - metric ``switch_cost``, SWITCH_STATUS cost equal to the cost measured
       at the ports, transaction model across every switch
   * - frequency switch cost at most 600 cycles after a granularity
       conversion
     - top_switch_debt, top_switch_debt_single, top_set1_refresh,
       top_set1_refresh_single, top_live_changes_271
     - metric ``switch_debt_cost`` of a start accepted right after a switch
       that converted all-bank ages, held with refresh off, into per-bank
       debt. The test fails unless that debt of rank 0 of channel 0 is -L,
       equal to the net's after the conversion and unchanged at the accept.
       The net's deadline and the transaction model on a read-back of every
       line of the region follow. The other three runs pass
       ``+switch_cost_limit=600``, which adds metric ``switch_cost`` to every
       switch they make

Protocol model, properties and invariants
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - requirement
     - tests
     - check that fails
   * - every command on the PHY fires a transition of the net, and a
       disabled transition fails the test
     - every top-level test, petri-selftest
     - ``petri_fire`` in the PHY model on every command
   * - a REFAB pays one whole rotation of the granularity in force (16
       per-bank, 8 per-2-bank, 1 all-bank), restarts the age of every bank
       of its rank and never takes debt below -L
     - petri-selftest, phy-model-test
     - debt and whole-interval ages of the net after REFABs, REFPBs and
       REFP2Bs in each granularity, at +31, at and below -L and after a
       switch from all-bank to per-bank, against values worked out from the
       rule
   * - bound checkers mirror the arcs, SymbiYosys proves them at two banks
       with short timings
     - every top-level test, formal-kmc_bank, formal-kmc_bank_col,
       formal-kmc_bank_ranks and formal-kmc_sched
     - protocol checker, k-induction at depth 16 and 12 (see Formal proofs)
   * - power-down and self-refresh reachable within a bound once traffic
       stops
     - formal-kmc_pwr_channel, top_switch_live, top_sr_exit_switch,
       top_train_in_pd
     - PDR proof of the unit's own 14 cycles, ``power_down_reachable`` and
       ``self_refresh_reachable`` of the protocol checker while the test
       enables the bound
   * - a rank leaves self-refresh only for one of the exit reasons of the
       interface specification (section Power-down and self-refresh), and
       refresh owed in self-refresh is not one of them
     - pwr_unit, pwr_unit_single, formal-kmc_pwr_channel, every top-level
       test
     - ``srx_listed`` of ``kmc_pwr_channel_prop`` (PDR proof and bound SVA).
       The unit testbench also holds a rank in self-refresh with refresh
       owed for 400 cycles, entered from the idle count and from
       ``sw_sr_request``, then fails unless a queued request takes it out
       and it enters again only after the refresh is paid
   * - a rank never leaves the data bus in the middle of a burst (idle
       PREA, PDE and SRE after the last data beat of the channel)
     - pwr_unit, pwr_unit_single, formal-kmc_pwr_channel
     - ``entry_drained`` of ``kmc_pwr_channel_prop`` (PDR proof and bound
       SVA) and ``entry_held`` of the checker. The unit testbench fails
       when a PREA of an idle entry, a PDE or an SRE is taken with a beat
       of the channel still to come or a RD or WR picked in the same cycle,
       with a phase of idle power-down at ``pd_idle`` 1 beside reads to the
       other rank
   * - power commands of a routine are placed once and not undone, and the
       routine ends
     - pwr_unit, pwr_unit_single, formal-kmc_pwr_channel
     - ``own_outside_routine`` of ``kmc_pwr_channel_prop`` and
       ``engine_free`` of the checker. The unit testbench runs an init
       routine with PREA, PDE, PDX, SRE, SRX and a last SRE, and fails on
       any command of our own before ``init_done``, a count of placed
       commands other than the routine's, or a routine that does not end.
       The rank left in self-refresh must then leave it within 40 cycles
   * - no maintenance command other than PDX and SRX is picked while a
       refresh of its rank is urgent or due
     - formal-kmc_sched, sched_unit, every top-level test,
       top_switch_long_routine, top_switch_long_routine_single,
       top_train_long_routine, top_switch_commit_p,
       top_switch_commit_p_single
     - ``maint_yielded`` of ``kmc_sched_chk``, judged by the refresh request
       and ``ref_due`` of the pick cycle. The three routine tests fail when
       an urgent REFAB waits longer than S + 16 ticks while a routine sends
       MRWs to its rank. The scheduler unit testbench sends 200 MRWs to a
       rank beside urgent per-bank refresh of it and fails on an MRW taken
       in a cycle with the request urgent or ``ref_due`` high, which it
       reaches in the cycle after each grant
   * - a command of kmc_pwr that waits behind a due refresh is withdrawn,
       and none but PDX and SRX is presented for a rank whose refresh was
       due
     - formal-kmc_pwr_channel, pwr_unit, pwr_unit_single, every top-level
       test
     - ``yield_withdrawn`` and ``load_not_due`` of
       ``kmc_pwr_channel_prop``, ``withdrawn`` and ``loaded_free`` of
       ``kmc_pwr_channel_chk``. The unit testbench's scheduler model holds
       every command but PDX and SRX while ``ref_due`` of its rank is high
   * - no SRE or PDE with an urgent refresh of its rank waiting in the cycle
       it is on the PHY
     - pwr_unit, pwr_unit_single, formal-kmc_pwr_channel
     - ``entry_not_due`` of ``kmc_pwr_channel_prop``. The unit testbench
       drives ``ref_due`` and ``ref_due_soon`` from one model of the refresh
       state and takes PDE and SRE in the first cycle they may go. It holds
       a rank busy through the pre routine of a switch, lets its refresh
       turn urgent just as it is free, and fails if the SRE is placed with
       ``ref_due`` high
   * - no more than four ACTs in one window
     - formal-kmc_bank, top_trace_faw, top_trace_faw_single
     - tFAW arc of the net and checker. The proof allows tFAW up to 24
       ticks, so five ACTs fit in one window at two banks, and it kills
       mutant 66 (window flag one tick loose). top_trace_faw sets tFAW to 40
       ticks against a tRRD of 4 and fails unless at least 20 spans of five
       ACTs come within 8 ticks of tFAW
   * - every AXI request gets exactly one response, with data matching the
       model
     - every top-level test
     - transaction model (data, duplicate or unsolicited response),
       40,000-cycle stall watchdog and drain limit (missing response)
   * - no command fires a disabled transition under the timing set in force
     - every top-level test, top_switch_live, top_dr15, top_sr3,
       top_found_switch_tset, top_found_switch_tset_single, petri-selftest,
       phy-model-test, formal-kmc_bank, formal-kmc_bank_col,
       formal-kmc_bank_ranks, formal-kmc_sched
     - every relation is judged by the set in force when its later command
       issues, and tokens and stamps keep their ages across a switch. The
       net and the checker both take the new set at the clock change, the
       cycle in which the last channel's ``freq_ack`` is seen. Every rank is
       in self-refresh from then until the swap in the design, so no command
       falls between the two. petri-selftest flags an SRX after a switch
       that lies between the old and a longer new tRFCab, tXSR or tSR, and
       an RD between the old and a longer new tRCD. It accepts an SRX and an
       ACT that meet a shorter new tSR or tRFCab before the old one has run
       out. phy-model-test places such an SRX after a real ``freq_req``
       handshake under a longer tRFCab (flagged by net and checker) and
       under a shorter tSR (legal)
   * - no bank exceeds its refresh deadline
     - every top-level test, top_dr5, top_dr8, top_urgent_ranks, top_sr3
     - refresh age of the testbench, refresh deadline of the net, largest
       gap per bank in the testbench

Formal proofs
-------------

Each proof has a prove task and a cover task, run one after the other on
one core by ``make formal-<unit>``. The property modules of ``dv/formal``
hold every property twice, as an immediate assertion for sby and as
concurrent SVA that is bound into every simulation. Every assertion has a
cover of its precondition, usually at the edge of its relation, and the
cover task fails when one is not reached.

.. list-table::
   :header-rows: 1
   :widths: 16 42 18 12 12

   * - proof
     - harness
     - prove
     - cover depth
     - time
   * - kmc_bank
     - kmc_bank alone, rank 0, banks 0 and 4 (bank groups 0 and 1). Picks
       of every command type follow only the pick rules of the scheduler
       (ready flag, masks of the previous pick, pairing).
     - k-induction, depth 16
     - 20
     - 213 s
   * - kmc_bank_col
     - the kmc_bank harness, with the column, rank and power-state
       properties only
     - k-induction, depth 12
     - 20
     - 107 s
   * - kmc_bank_ranks
     - the kmc_bank_col harness at bank 0 of both ranks, with tCCD_R and
       tRTW only
     - k-induction, depth 12
     - 20
     - 31 s
   * - kmc_sched
     - kmc_sched with kmc_bank, two read and two write entries, rank 0,
       banks 0 and 1. Queue entries, maintenance requests of every row
       command, and the refresh requests and MR4 polls of kmc_ref are free
       inputs.
     - k-induction, depth 16
     - 20
     - 241 s
   * - kmc_ref
     - kmc_ref, both ranks
     - k-induction, depth 8
     - 40
     - 16 s
   * - kmc_pwr_channel
     - one channel sequencer, with a model of the rank states and the PHY
       data
     - PDR, unbounded
     - 30
     - 68 s

The times are those of one ``make JOBS=2 -j2 formal`` on the present tree,
in which every proof and every cover task passed. It took 6 min 27 s of
wall time and 400 s of CPU time, two proofs at a time, on a machine at a
load average of about 16. Proof times grow several fold with the load, and
the README gives those of the last ``make ci``.

The kmc_bank and kmc_sched harnesses take row timings up to 12 ticks, tFAW
up to 24 ticks and tRFCab and tRFCpb up to 16 ticks, which keeps every
interval within the induction depth. Five ACTs at two banks need at least
20 ticks, because every ACT after the second needs a PRE in a cycle of its
own, so a tFAW of 21 or 23 ticks makes the window bind. The cover
``f_seen_faw_only`` is reached with a closed bank that a fifth ACT could take
under every arc but tFAW, one tick early. Mutant 66 (the window flag one
tick loose) fails the proof at step 14. The earlier harness, with tFAW up
to 20 ticks, passed with the mutant applied.

The kmc_bank harness also holds tCCD, tWTR, tRTW and tCCD_R to 12 ticks.
At both ranks (kmc_bank_ranks) the masks of the previous pick apply within
one rank, except that an MRR and a column pick never share a cycle or
follow each other, as in the scheduler.

The row properties of ``kmc_bank_prop``, proved in the kmc_bank and
kmc_sched harnesses, are:

* ACT only to a closed bank, and tRCD, tRAS, tRPpb, tRPab, tRC, tRRD and
  tFAW,
* PDE and SRE with every bank of the rank closed,
* REFAB with every bank of the rank closed, REFPB and REFP2B only to
  closed banks (a pair is bank b and b + 8), and tRFCab and tRFCpb before
  the next ACT to a refreshed bank,
* ACT alone in its cycle, since it fills both command ticks,
* a swap of timing sets only with every bank of the channel closed and
  every interval of the old set run out, with no assumption about
  self-refresh. The ages run on through the swap, and every relation
  takes its interval from ``timing_active``, so a command after a swap is
  judged by the new set from the commands before it,
* the open flags of kmc_bank equal to the ACTIVE places of the net.

The column and rank properties, proved by kmc_bank_col at rank 0 except
tCCD_R, which only kmc_bank_ranks proves, are:

* tCCD_L and tCCD_S between RDs and between WRs of a rank, with an MRR
  counted as a read in every bank group,
* tWTR_L and tWTR_S from WR to RD and MRR, and tRTW from RD or MRR to WR
  of any rank,
* tCCD_R between RD, WR and MRR of different ranks,
* tRTP and tWR before PRE and PREA,
* tpbR2act from REFPB or REFP2B to an ACT of a bank that it left out, and
  tpbR2pbR between per-bank refreshes of a rank,
* tMRR, tXP, tXSR and tRFCab before every later command of the rank,
  tMRW between MRWs and tMRD from MRW to every other command, and tCKE
  and tSR before PDX and SRX,
* a swap of timing sets only after these intervals have run out.

An ACT to a bank that the refresh covered is bound by tRFCpb, so we read
the tpbR2act row of the timing table as applying to the other banks only.
Each property is a timed arc of the net, as the command-to-command
blocking periods of the reference document (DRAMPyML: A Formal Description
of DRAM Protocols with Timed Petri Nets, section on timed-inhibitor-reset
arcs). Induction fails at depth 10 on tRFCab before a later command, which
spans up to 16 ticks, and succeeds at depth 12. kmc_bank_ranks fails
induction at depth 8 and succeeds at 12. Its covers reach tCCD_R and tRTW
between ranks, and those of kmc_bank_col the other-group cases and
tpbR2act. The relations within a rank are proved with rank 1 idle only,
because a proof of every column and rank property at both ranks with two
banks each took about 230 s of CPU time, against about 90 s and 20 s for
the two proofs that replaced it, on the tree that split them. On a copy of kmc_bank, each ready-flag compare behind these
relations was made one tick loose in turn, and each copy fails a proof in
the base case.

The state and refresh rules are proved in the kmc_bank harness only. The
row rules are part of the kmc_bank proof and the others of kmc_bank_col:

* PRE only to an open bank (kmc_bank),
* tRPpb from a PRE of a refreshed bank to REFPB and REFP2B and from a PRE
  of any bank of the rank to REFAB, tRPab from PREA to all three, and tRRD
  from an ACT of the rank to REFPB and REFP2B (kmc_bank),
* RD and WR only to an open bank (kmc_bank_col),
* no command but PDX to a rank in power-down and none but SRX to a rank in
  self-refresh, and PDX and SRX only from those states (kmc_bank_col).

As lemmas for its induction, kmc_bank_col compares the power-down and
self-refresh places of the net with the rank flags of kmc_bank, and the
ACTIVE places with the open flags as kmc_bank does.
The kmc_sched harness leaves the four rules out (they are enabled by
``KMC_BANK_HARNESS``, which only the kmc_bank proofs define), because it
does not connect the rank flags. The covers reach an RD, WR or PRE to a
bank that was precharged before, a PDX and an SRX from their states, and
every refresh type at the edge of each of its periods.

kmc_bank_chk carries the same four rules as concurrent SVA, from places
and ages of its own that it keeps at the PHY slots, so bank_unit,
sched_unit and every top-level test check them apart from the net of
``kmc_bank_prop``.

Each arc was loosened on a copy of kmc_bank (mutant rows 71 to 82), by
one tick for a timer compare and by removing the term for a state rule.
The tRPpb compare of the REFPB flag is shared with ACT, so row 71 removes
it from the REFPB flag instead.
Every copy fails its proof in the base case with a counterexample on the
assertion of that arc, and the unchanged proofs pass.

.. list-table::
   :header-rows: 1
   :widths: 8 50 18 24

   * - row
     - change
     - proof
     - failed assertion
   * - 71
     - tRPpb term removed from the REFPB flag
     - kmc_bank
     - ``f_refresh_rppb_met``, step 8
   * - 72
     - tRPab one tick loose in the REFPB flag
     - kmc_bank
     - ``f_refresh_rpab_met``, step 6
   * - 73
     - tRRD one tick loose in the REFPB flag
     - kmc_bank
     - ``f_refresh_rrd_met``, step 6
   * - 74
     - tRPab one tick loose in the REFAB flag
     - kmc_bank
     - ``f_refresh_rpab_met``, step 6
   * - 75
     - tRPpb one tick loose in the REFAB flag
     - kmc_bank
     - ``f_refresh_rppb_met``, step 8
   * - 76
     - open term removed from the PRE flag
     - kmc_bank
     - ``f_pre_to_open``, step 6
   * - 77
     - open term removed from the RD flag
     - kmc_bank_col
     - ``f_col_to_open``, step 6
   * - 78
     - open term removed from the WR flag
     - kmc_bank_col
     - ``f_col_to_open``, step 6
   * - 79
     - power-down term removed from the awake condition
     - kmc_bank_col
     - ``f_pd_exit_only``, step 6
   * - 80
     - self-refresh term removed from the awake condition
     - kmc_bank_col
     - ``f_sr_exit_only``, step 6
   * - 81
     - power-down term removed from the PDX flag
     - kmc_bank_col
     - ``f_pd_exit_only``, step 6
   * - 82
     - self-refresh term removed from the SRX flag
     - kmc_bank_col
     - ``f_sr_exit_only``, step 6

Each copy was run with ``make formal-kmc_bank`` or ``make
formal-kmc_bank_col`` on the tree that added these rules. With the property
module and harness of the tree before them, the proofs pass on the copies of
rows 71 to 76, 81 and 82. kmc_bank_col already failed on the other four, on
``f_rtp_met`` (row 77) and ``f_wr_met`` (row 78) at step 8, and on the
harness lemma that a rank in power-down or self-refresh has every bank
closed (rows 79 and 80) at step 6.

We also read kmc_bank_chk into the kmc_bank harness for a bounded sby run
to depth 14, which ``make formal`` does not run. Its immediate forms pass
on kmc_bank and fail on the copies of rows 71, 73, 77 and 79, each on the
assertion of its arc. Row 77 reaches ``f_col_to_open`` only with
``open_consistent`` left out, because that check fails one cycle earlier
on the RD flag. bank_unit at seed 7 fails on rows 71, 77 and 79 through its
flag reference or ``open_consistent``, but passes with row 73. bank_rrd_unit
fails on row 73 through ``p_refresh_rrd_met`` of the bound property module,
and the mutant table names it as the test of that row.

The specification has no tRRD before REFAB, which needs every bank of the
rank closed anyway. The proofs leave out every timing longer than the
ranges above, and the state and refresh rules at rank 1 and in the
kmc_sched harness. The protocol checker and the C net check all of them in
every simulation.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - corner case
     - tests
     - check that fails
   * - a switch requested while per-bank refresh is postponed to its limit
       and the write queue is above its high watermark
     - top_switch_ref_postponed, unit_ref
     - a monitor writes the switch start as soon as the debt of rank 0 is
       at P and the write queue above wm_high, read from the bound
       checkers, and the test fails unless both still hold when kmc_pwr
       accepts the start, in both directions, after at most 8 tries.
       Then the switch checks of ``run_switch``, the net's deadline, the
       transaction model on a read-back of every written line, and a
       refresh count per rank that must match the intervals spent outside
       self-refresh within 2, so debt dropped at SRE fails. unit_ref
       checks that debt and ages freeze at SRE against its model
   * - a partial write whose ECC read returns a double-bit error
     - top_ecc_rmw_double, unit_ecc_code
     - transaction model expects SLVERR for the poisoned word, CNT_ECC_UNCORR
       and ECC_ERR_INFO must move, the read-modify-write RD must reach the PHY
   * - self-refresh exit going straight into a switch
     - top_sr_exit_switch
     - the switch checks of ``run_switch``, tSR and tXSR arcs of the net
   * - same-ID reads split across channels
     - top_split_id
     - transaction model, which requires every R to belong to the oldest
       open read of its ID and to carry the data of that line
   * - a training request during power-down
     - top_train_in_pd
     - ``train_phy_req`` still high after 20,000 cycles, no periodic
       training step, ``train_req`` with a rank not awake and closed

top_sr1 runs at seed 204. Since the column direction gives way when its
queue has no ready entry, scrub reads wait less, and at the earlier seed
195 (and at 196 and 197) no write reached a line while its scrub read was
queued, so the test failed its own precondition. At seeds 198 and 201 to
205 the race is reached one to four times a run, which is thin.
top_sr1_aimed aims at it. It keeps the bank of each scrubbed line busy with
row hits to another row, so the scrub read waits for its age cap, and sends
a full write of the line into that wait. It fails when fewer than 20 races
are reached in a run.

Cases found by verification
---------------------------

Each of these tests aims its stimulus at one narrow case of a rule of the
interface specification, so that a break shows early in the run.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - test
     - case
     - check that fails
   * - top_found_livelock
     - ECC on, both age caps 0, wm_high 16 and wm_low 4, bursts of 20 to
       400 cycles of reads and writes (four in five writes with partial
       strobes) over 4,096 lines in four rows per bank, each followed by
       quiet ports
     - a burst whose requests are not all answered within 2 x 96 x E
       cycles of the ports going quiet, with E the entry time of the
       scheduler bound (107 cycles at the fast point), or no RD or WR on
       any channel for 4 x E cycles plus P + 1 REFAB of each rank (3,326
       cycles) while a response is owed, then the transaction model
   * - top_found_uc_power, top_found_uc_power_single
     - init routine RESET, WAITPHY, CMD PREA to both ranks, PDE and PDX to
       rank 0 around WAIT 10, SRE and SRX to rank 1 around WAIT 20
     - PREA, PDE, PDX, SRE and SRX on the PHY not exactly the routine's in
       its order, an exit closer to its entry than the WAIT, or STATUS
       without init_done 3,000 cycles after CTRL.init_start
   * - top_found_uc_call, top_found_uc_call_single
     - the same commands in a subroutine reached by CALL after MRWTBL and
       an MRR of MR4
     - as above, and MRW and MRR counts other than the table's, or a PREA
       before the last of them
   * - top_found_pd_data, top_found_pd_data_single
     - pd_enable with pd_idle 1, reads to rank 0 every 5 to 60 cycles, rank
       1 idle
     - protocol checker (entry_data_idle), and fewer than 50 PDE
   * - top_found_wrap
     - one WRAP read and one WRAP write of 16 beats of 4 bytes at line
       offset 40, then 150 WRAP writes each raced by a full-line write of
       another port to the same line
     - CNT_PORT_RD or CNT_PORT_WR not rising by exactly 1 and not exactly
       one RD or WR on the PHY, and a read after both B that returns
       neither write's whole line
   * - top_found_wrap_lines, top_found_wrap_lines_single
     - ECC off, port 0 alone, each burst as a read and as a write on a
       window of its own: WRAP 4 x 32 bytes from line offset 32, 8 x 16
       from 48 and 16 x 8 from 8 (two lines each), 16 x 16 from offset 16
       of the first and of the third line (four lines), 16 x 32 from offset
       32 of the first and of the sixth line and 8 x 32 from offset 32 of
       the second line (eight and four lines). As controls, WRAP windows
       entered at a line start or of one line or less, and INCR bursts
     - CNT_PORT_RD or CNT_PORT_WR not rising by the number of lines the
       burst fields touch (one line request per line, section Counters),
       the other counter rising, or not exactly one RD or WR on the PHY to
       each of those lines, then the transaction model on the R beats and
       on a read-back of the written lines
   * - top_found_wrap_order
     - port 0 writes WRAP 4 x 32 bytes from line offset 32 of a 128-byte
       window (line A in two parts) while port 1 writes line A whole,
       started 0 to 11 cycles after port 0, with the last W beat of port 0
       held 0 or 6 cycles. Then port 0 reads the same WRAP shape while port
       1 writes line A, started 8 cycles before to 3 cycles after it
     - line A read back after both B that is not one write's whole line,
       or R beats 0 and 3 of the WRAP read that are not one version of
       line A (section Ordering and hazards)
   * - top_found_switch_status
     - SWITCH_STATUS read back to back through six switches with requests
       queued
     - any read with busy clear whose cost differs from the cost taken
       from the PHY trace by the definition of the Frequency switch section
   * - top_found_scrub_init
     - no command reaches a DRAM in reset, and scrubbing waits for
       initialization. ECC enabled, then ECC_CTRL 0x00000001 and a scrub
       range of rows 1200 and 1201, every other register and COMMIT before
       CTRL.init_start. The init routine holds the DRAM in reset for 400
       cycles after the PHY is ready. The ports stay idle for 3,000 cycles
       after initialization, then 16 writes and reads go to the scrubbed
       rows
     - a command while ``dram_reset_n`` is low (test, PHY model and
       protocol checker), any command but MRW and MRR more than two cycles
       before ``irq`` rises with STATUS.init_done, a WR or a RD outside the
       scrub rows while the ports are idle, no scrub RD on a channel, scrub
       RDs out of the scrub order from rank 0, bank 0, column 0 of row
       1200, ECC or scrub counters above zero for clean lines, then the
       transaction model
   * - top_found_switch_tset, top_found_switch_tset_single
     - set 0 the fast point with tXSR 331 and tSR 18 ticks, set 1 the same
       times at half speed (tRFCab 161, tXSR 166, tSR 9), all-bank refresh
       in both, P = 2, a pre routine of three MRWs and no traffic. Three
       switches back to set 0: one written right after a REFAB under set 1,
       one from self-refresh entered under set 1, and one to a set 0 whose
       tSR is raised to 160 ticks, with ``freq_ack`` 1, 4 and 2 cycles after
       ``freq_req``
     - net and protocol checker at the SRX after each swap (tRFCab, tXSR,
       tSR of set 0 from the REFAB, the SRX before the switch and the SRE),
       and an SRE of the switch that is not within tRFCab or tXSR of set 0
       of that REFAB or SRX

Resets
------

The block has one clock and one reset, so a reset of one clock domain alone
is the reset of the whole block. Every reset test drops the open
transactions, clears the transaction model, and brings the block up again
through the firmware. Cycle R is the first cycle in which the controller
samples ``rst_n`` high.

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - requirement
     - tests
     - check that fails
   * - each reset alone, in mid-traffic, with an access in the first cycle
       after it ends
     - top_reset, top_reset_traffic, top_reset_switch, top_reset_train,
       top_reset_sr, top_switch_reset, top_reset_first, and each with
       ``_single``
     - a ready output while ``rst_n`` is low, the APB access of cycle R not
       answered in R + 2, AXI ready before the init_done interrupt, a
       response before any new request, lost lines not read as fill,
       ``dram_reset_n`` high after reset
   * - no port accepts a transfer while the logic behind it is in reset
     - every top-level test, the reset tests
     - ``no_ready_in_reset`` of the reset and AXI checkers, ready rule of the
       testbench

The reset tests:

.. list-table::
   :header-rows: 1
   :widths: 22 34 10 34

   * - test
     - reset points
     - builds
     - checked
   * - top_reset
     - mid-traffic, three times
     - both
     - APB read of ID in R, AXI read and write raised in R + 1 and held
       until initialization, then answered by the model
   * - top_reset_traffic
     - mid-traffic, five times, resets of 1, 2 and 3 to 20 cycles, ECC
       alternating in the full build
     - both
     - as top_reset, and lines written before the reset read as fill
   * - top_reset_switch
     - switch pre routine, after SRE, ``freq_req`` outstanding, after the
       timing-set swap
     - both
     - as top_reset_traffic, with the clock back at the boot point
   * - top_reset_train
     - periodic job before its TRAIN step, periodic TRAIN step outstanding
       (twice), TRAIN step of the init routine
     - both
     - as top_reset_traffic
   * - top_reset_sr
     - every rank in software self-refresh, just after SRE, SRX in progress
     - both
     - as top_reset_traffic
   * - top_switch_reset
     - shortly after a switch start and with ``freq_req`` outstanding
     - both
     - as top_reset, then two switches that must complete
   * - top_reset_first
     - idle, mid-traffic, switch pre routine, ``freq_req`` outstanding,
       periodic TRAIN step outstanding, every rank in self-refresh, in one
       run
     - both
     - AR, AW and W on every port and an APB access in R, held until
       accepted, each answered by the model after the new initialization,
       the first reads as fill of lines written before the reset, the
       first writes read back from another port, the counts of the reset
       checker for cycle R

top_reset_first alternates the APB access of cycle R between a read of ID
and a write of UC_ENTRY that is read back, and the full build runs the
segments after the idle and ``freq_req`` resets with ECC on. Its resets
last 1, 2 and then 3 to 20 cycles.

Two outcomes are not stated exactly by the interface specification, and
the checks assume the following:

* The APB port answers in the first cycle after reset. We take this to
  mean that an access whose setup phase is in cycle R ends in R + 2 like
  any other access.
* AXI ready may rise once STATUS.init_done is set. IRQ_STATUS.init_done
  follows STATUS.init_done and ``irq`` follows IRQ_STATUS, so we allow a
  ready up to two cycles before the rise of ``irq``.

A master may raise a valid only after the first clock edge with reset
released, which is R + 1. top_reset_first raises AR, AW and W one cycle
earlier, together with the release, because the controller must hold off
a request in any cycle after reset as well.

Flow
----

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - requirement
     - target
     - state
   * - lint of each shipped build
     - ``make lint``
     - static stage of ``make ci``, run together with ``make elab``
   * - elaboration with no latch, loop, undriven or multiply driven net
     - ``make elab``
     - static stage of ``make ci``
   * - self-checking unit and top-level tests
     - ``make test``
     - stage of ``make ci``, all but the long tests below
   * - long top-level tests
     - ``make perf``
     - outside ``make ci``, listed in Tests outside make ci
   * - formal proofs at small sizes
     - ``make formal``
     - stage of ``make ci``, six proofs
   * - 30 one-line mutants, at most two waived
     - ``make mutants``
     - stage of ``make ci``. The table has 56 rows (37 in control and 19
       in data logic). In the last ``make ci`` 48 were killed, 7 survived
       and were proved equivalent (four by eqy, three by SymbiYosys
       miters), and 1 is waived
   * - 90% line and branch coverage and the cover points
     - ``make coverage-check``
     - stage of ``make ci``, over the line, branch and cover point counts
       that the tests of ``make test`` write. A test that failed and is not
       a listed known issue, a missing or truncated data file, a module
       under 90%, an unhit cover point without an exclusion and an
       exclusion that excludes nothing each fail the stage. ``make
       coverage`` runs the tests of ``make perf`` as well and adds toggle
       counts, outside ``make ci``
   * - Murphi ordering models
     - ``make model``
     - outside ``make ci``, as required. On the present tree the six runs
       of the present rules pass with the state counts that the ordering
       section of the interface specification gives, and each of the
       eight runs of an older rule finds its expected counterexample
   * - full-size synthesis and timing
     - ``make synth``
     - outside ``make ci``. ``make synth`` takes kmc_full and then
       kmc_single whole, and fails on a negative worst setup or hold slack
       at WC or BC at floorplan, and on a missing or unparsable report.
       Hold is repaired at floorplan before it is reported. kmc_single
       passes on the present tree. kmc_full misses setup at the candidate lookup of kmc_ecc
       (see the README)
   * - layout at the stated clock and gate-level simulation
     - ``make pnr``, ``make gls``
     - outside ``make ci``. ``make pnr`` lays out every unit of both
       builds, each run failing on a negative worst setup or hold slack at
       WC or BC on the final database, on a router DRC count above zero, on
       any unrouted signal net of the final database, on a design with
       ``rst_n`` whose reset paths are not timed, and on a missing or
       unparsable report, and fails if any run fails. Twelve of its 32
       runs have a layout on the present tree and flow, and three of them
       miss setup. The README lists the runs and the units not laid out.
       ``make gls`` passes on the netlist of the present tree (see below)

Gate-level simulation
---------------------

``make gls`` replays top_gls_single on the synthesized netlist of kmc_single
in Icarus, with the ASAP7 cell models and the macro models of ``rtl/``. A
Verilator run of the RTL records every port of kmc_single once a cycle and
must pass its own checks, so the recorded outputs are ones that the
reference model accepted. The replay applies the recorded inputs and
compares the outputs in every cycle. Handshake and status outputs are
compared in every cycle, a payload only while its valid is asserted, and a
write data byte only where its mask bit is clear.

The netlist is replayed four times:

* once with every flop unknown, which is how the cell models start,
* three times (seeds 1, 2 and 3) with every flop started at a random
  value, as in silicon, after which reset sets the flops that have one.

The first replay checks reset, because a flop with a reset that reset
misses stays unknown there. The seeded replays check function, because in
them no flop starts unknown. A missing reset cannot be seen in a seeded
replay.

For the seeded replays the build folder holds a copy of the ASAP7 flop
models (``syn/gls/kmc_gls_cells.py``) in which the flop primitive loads a
start value before the first clock edge. The patched primitive has a name
and include guard of its own, because the other cell files of the library
define the stock one too. A start value given only to the flops without a
reset does not survive reset. Their load enables come from control state
that is still unknown at the first clock edge, so they load an unknown
value there and keep it.

Flop classes
~~~~~~~~~~~~

A flop counts as having a reset when its RTL register bit is reset. Yosys
reads the RTL with ``rst_n`` tied low, and a register bit whose next value
folds to a constant is one that reset sets. That reading keeps every
register, also those behind module outputs that the single build leaves
unused, because the hierarchical netlist keeps their flops too. A flop of
the netlist is matched to an RTL register bit in one of three ways:

* by name, where Yosys names the flop after the register bit or after the
  module output that it drives,
* by its whole register, where synthesis lays out a memory of registers in
  other words than the RTL and every bit of the register has one class,
* by the registers of its own instance that no other flop matched, where
  Yosys names a flop by number only, as it does when it re-encodes a state
  machine. The flop takes their class when all of them have one.

A flop that is still unmatched is counted apart and is never taken as
having a reset. When reset is released every flop with a reset must be
known, and the testbench names the register of any that is not.

The netlist of the present tree has 46,860 flops. Reset is released in
cycle 10.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - class
     - flops
     - at reset release
   * - with a reset
     - 19,910
     - Control state. None is unknown in any replay.
   * - without a reset
     - 26,935
     - Payload, queue entry fields and register arrays. 25,138 are unknown
       in the first replay, and 768 in each replay with seeds 1, 2
       and 3.
   * - unmatched
     - 15
     - Flops named only by number that match no RTL register, so reset is
       not checked for them. 3 are unknown in the first replay and none in
       the seeded ones.

Four-state pessimism
~~~~~~~~~~~~~~~~~~~~

Earlier netlists showed flops with a reset going unknown after reset
although their real value was known. Each case is now avoided in the RTL:

* The refresh ages of a rank (kmc_ref) and the age-cap counters of a queue
  (kmc_cmdq_age) are one vector each, with reset in a branch of its own.
  As arrays, synthesis laid them out as memories with the reset merged
  into the write data, and the next value reduced to ``Q & ~Q``, which is
  unknown while Q is.
* ``fwd_done_slot`` and ``fwd_done_entry`` of kmc_dp_read are reset and
  load only when a forward is done. Synthesis had merged their valid
  qualifier into the slot decode of the write occupancy count of
  kmc_cmdq, and the unknown reached the arbiter grant.
* kmc_sched masks every field of an entry with its valid bit before the
  picks, because one netlist decoded the bank bits of empty entries
  ahead of that mask, and ``row_cmd_valid`` went unknown.
* The descriptor fields of the read reorder buffer that ``slot_ready_reg``
  reloads from every cycle are reset, so the ready bits of free slots stay
  known.

Results
~~~~~~~

On the netlist of the present tree the replays from unknown flops and
with seeds 1, 2 and 3 match the RTL recording in all 3,223 cycles of
top_gls_single and end in ``GLS PASSED`` (``make gls``).

Testbench build
---------------

Each top-level testbench is one Verilator model of the whole build with
every checker, property module and cover module bound in. Verilator inlines
every instance of tb_full (448 on an earlier tree) into the root class, so
each channel, port and bound checker is compiled once per instance. The C++
compile of that model is the largest single cost of ``make test``, and it
decides whether a mutant of the channel or top level can be built within its
limit.

We compile the fast code of every simulation model at ``-Og`` and the
start-up code at ``-O0`` (``SIM_OPT`` in the Makefile, ``TB_OPT`` in
``dv/tests.mk``). On an earlier tree, on one 6 MB file group of tb_full, g++
took 69 s at ``-O1`` and 32 s at ``-Og``, and top_perf_random ran 19% slower
at ``-Og`` (125.0 s against 104.7 s). The mutant stage builds top-level
testbenches at ``-O0``, because a mutant that changes the root model misses
the object cache for every file. ``-fno-inline-functions-called-once`` gave
nothing.

We measured ``make build/tb_full/Vtb_top`` and
``make build/tb_single/Vtb_top`` on an earlier tree, pinned to two cores
(``taskset -c 0,1``, ``JOBS=2``) without the object cache, on a machine
shared with other builds at a load average of 14 to 21, so the CPU times are
the figures to compare:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - testbench
     - build CPU at ``-O1``
     - build CPU at ``-Og``
   * - tb_full
     - 1,168 s
     - 651 s
   * - tb_single
     - 867 s
     - 474 s

On that tree the 148 MB of C++ of tb_full, counted by hierarchical name, was
61 MB of design (the two channels 48 MB, of which the command queues take
14.5 MB, kmc_ecc 11.4 MB, the bank property module 6.5 MB, the datapath 4.1
MB and the scheduler 3.5 MB, and the four ports 11 MB), 51 MB of test
program and 4.1 MB of protocol checker. Of the test program, 36 MB are the
firmware and APB tasks, which Verilator pastes into every place they are
called. Moving them into a class reached through a virtual interface would
compile them once; we have not done it. Verilator 5.052 refuses
``no_inline`` for these tasks, because they read module signals.

The write line buffer of ``kmc_axi_port_wbuf`` holds one mask and one data
vector per entry, written under the byte enables of the beat. As one
register per byte it gave Verilator 512 always blocks per port, about a
tenth of the generated code. Both forms hold the same flops with the same
enables. axi_port_full and axi_port_single give identical logs on their
seeds with either form, and the top-level tests pass on the new one. A Yosys
equivalence run could not pair the registers, whose names differ, and was
not completed.

Hierarchical Verilation, which would compile one copy of kmc_channel and
kmc_axi_port, does not work with Verilator 5.052 on this design:

* Both modules have parameters. The final run of ``--hierarchical`` ignores
  the library of a parameterized block and inlines the module again, so the
  model is no smaller. In a small test case the instances were dropped
  from the model altogether.
* A module without parameters (kmc_bank, kmc_sched) does become a separate
  library, but every ``bind`` to it is applied a second time in the final
  run, to the wrapper, so its checkers get a copy wired to the wrapper.
* The testbench reads the refresh debt of kmc_ref and the write queue
  level of kmc_sched by hierarchical name, which Verilator refuses inside a
  hierarchical block.

Continuous integration time
---------------------------

``make ci`` prints the wall time of each stage and the CPU time of the
processes it ran. The README gives the stage times of the last clean-clone
``.ci/run`` (``make ci JOBS=8``), made on a loaded machine. Mutant rows 62 to 64
each build a whole single-build testbench at ``-O0`` (about 320 s of CPU),
so on a loaded machine they come closest to the 900 s limit of a mutant.

An earlier clean-clone ``.ci/run``, of an earlier tree with an empty object
cache and two layout runs beside it, took 44 min 40 s and 9,736 s of CPU
time, and rows 62 to 64 took 541 to 634 s each. Pinned to two cores
(``taskset -c 0,1``, ``JOBS=2``) on the shared machine, a clone of another
earlier tree ran its static stage in 828 s (281 s CPU) and its test stage
in 5,070 s (4,076 s CPU). It was stopped in the formal stage, so no
two-core total is measured.

Run conditions
--------------

Every figure of the README was measured on one eight-core machine that
was shared with other builds and with up to two layout runs. Wall times
therefore vary from run to run, and the CPU times are the figures to
compare.

* Layout wall time is summed over the flow logs. kmc_bank was tried twice.
  At 50% utilization global routing overflowed next to its 2,513 pins, and
  at 30% clock tree synthesis hit the buffer limit of the flow. The second
  layout of kmc_init, with the registered store read, was stopped in
  detailed routing, so the README gives the first layout. A third kmc_bank
  layout, with the port budgets at 35% utilization and its pins three
  tracks apart, was stopped in detailed routing.
* In ``make synth UNIT=kmc_sched`` on earlier trees, with the old port
  delays, the pick pipeline first reached -293.4 ps at WC but let random
  reads with ECC fall to 64.4%, because the idle-bank ACT bypass waited for
  banks whose entries were not ready. With that fixed it held every target
  at -330.9 ps, and a second attempt on the path from the queue inputs
  reached -299.1 ps.
* A registered ``pin_wr_valid`` in kmc_cmdq first failed ``a_pin_kept``
  with the early check-byte lookup (top_ecc_random, seed 161). It holds
  since every port write is pinned in G + 1 and kmc_ecc skips the
  write-back launch of a line looked up the cycle before.
* ``make coverage`` builds its instrumented testbenches at ``-Og``. In its
  last run, on an earlier tree and the loaded machine, they took 23 and 21
  minutes to build with at most 2.2 GB per process, and the instrumented
  tests ran six to seven times slower than the normal ones.
* The mutant stage once failed on a full build disk (empty status files).
  The runner now removes each copy's build folder after its result, and
  ``.ci/run`` stops when less than 25 GB is free.

Further tests
-------------

These tests are not named in the tables above. The top-level ones among
them also carry the checks of every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 26 36 38

   * - test
     - stimulus
     - check that fails
   * - top_ecc_random
     - ECC on, random traffic over lines filled beforehand
     - transaction model
   * - top_decerr_single
     - the decode-error bursts of top_decerr on the single build
     - transaction model, CNT_DECERR below the lines sent
   * - top_apb_errors, top_apb_errors_single
     - every access that the register map refuses, under traffic on every
       port
     - an access without PSLVERR, a refused read with nonzero PRDATA, a
       register changed by a refused write
   * - top_live_changes, top_live_changes_2, top_live_changes_single,
       top_live_changes_1009, top_live_changes_1104_single,
       top_live_changes_1133_single, top_live_changes_1134_single
     - random traffic while switches, MR4 rate changes, COMMITs of QoS and
       scheduler settings and a new granularity for the next switch come
       at random points, some settings committed while a switch runs
     - transaction model, the net's deadline, open transactions at the end,
       no switch that changes the granularity. A run whose random rounds
       change no granularity adds one switch that does.
       top_live_changes_271, top_live_changes_1009 and the three
       single-build seeds also check the switch cost against 600 cycles
   * - top_live_rate_limit_single
     - MR4 rate steps between 1x, 2x and 4x while all-bank refresh is
       postponed to within two of its limit under row hits, each step made
       only with both ranks at that debt
     - the net's deadline, the refresh count against the rate read back,
       no overrun counted, the transaction model, and a rank that has left
       the debt before a step is read back
   * - top_ref_overrun
     - a timing set that breaks the refresh rule, overload, then a clear
       of REF_ERR and a cool-down
     - no overrun counted, debt of a 1x channel above +31, REF_ERR fields,
       ``irq`` with IRQ_STATUS.ref_overrun enabled, ``irq`` high with
       nothing pending
   * - top_refresh_switch_first
     - per-2-bank refresh in both sets, P = 2 and L = 2, an idle
       controller, a switch written within 80 cycles of the third REFP2B of
       rank 0 (the first after the pull-ins), then a switch back
     - switch cost above 600 cycles, a start later than 80 cycles after
       the REFP2B
   * - top_refresh_switch_early_pb
     - per-2-bank to per-bank switch within 4,000 cycles of init_done, P = 4
       and L = 2, then three rotation intervals idle
     - more REFPB of one rank in one rotation interval than 16 + P + L + 2,
       CNT_REF_OVERRUN above zero, REF_ERR valid, IRQ_STATUS.ref_overrun
   * - top_refresh_switch_hits_single
     - per-bank set 0 and per-2-bank set 1, P = 1 and L = 3, writes with
       row hits on every bank, twelve switches 2,000 to 3,000 cycles apart
     - switch cost above 600 cycles (measured at the ports, or the reported
       cost when nothing is queued), the age check at every SRE
   * - top_refresh_switch_ab_pb_single
     - all-bank set 0 (tREFI 4,485 ticks) and per-bank set 1 at the slow
       point (tREFIpb 280 ticks), P = 1 and L = 0, no traffic, a switch
       about 1,900 cycles after the first REFAB
     - a bank at P + 1 rotations of refresh time
   * - top_refresh_switch_ab_late
     - all-bank to per-bank at P = 8, refresh held off until 85% of the
       fourth all-bank interval and enabled again just before the switch, so
       its SRE falls late in an interval
     - CNT_REF_OVERRUN above zero, REF_ERR valid, IRQ_STATUS.ref_overrun
   * - top_refresh_switch_sre
     - per-bank set 0 and per-2-bank set 1, P = 1 and L = 1, writes with
       row hits on every bank of both channels, twelve switches 2,000 to
       3,000 cycles apart
     - an SRE while a bank of the rank is at P rotations of refresh time,
       switch cost above 600 cycles
   * - top_switch_long_routine, top_switch_long_routine_single
     - all-bank refresh in both sets, P = 1, MR4 at the 4x rate, a switch
       pre routine of three MRWTBL words of 63 entries (378 MRWs per
       channel, each rank every tMRW) with random traffic, to set 1 and back
     - no REFAB within S + 16 ticks of a bank reaching P rotations of
       refresh time, a rank without a REFAB between its first and last
       routine MRW, routine MRWs out of order or missing, a bank at its
       deadline
   * - top_train_long_routine
     - the settings of top_switch_long_routine and a periodic training
       routine of four to six such MRWTBL words before its TRAIN step, one
       job on every channel and one on channel 0 alone
     - the checks of top_switch_long_routine, and an MRW on a channel
       outside the job
   * - top_switch_commit_p, top_switch_commit_p_single
     - all-bank refresh, P = 8 and L = 2, MR4 at the 4x rate, traffic that
       keeps rows open, and a REF0 COMMIT during a switch that lowers P. The
       full build lowers it to 1 halfway through tRFCab of an urgent REFAB,
       so a close PREA meets the next REFAB. The single build lowers it to 2
       right after the close PREAs, so the pre routine's MRWs meet the
       REFABs
     - an urgent REFAB not on the PHY within the waits of the refresh rule
       plus 16 ticks, judged from the debt and ages of the net, and an MRW,
       PDE or SRE placed while the refresh of its rank is urgent
   * - top_ref_ranks_same_cycle
     - both ranks at 1x with row hits on every bank, so their intervals
       fall in one cycle while both owe refresh
     - CNT_REF_POSTPONED not two higher for each such cycle, too few such
       cycles
   * - top_sr6_interval
     - partial writes on every channel with a scrub interval of 1,024
       cycles
     - more read-modify-write RDs between two scrub RDs than the bound of
       the specification, scrub RDs closer than the interval, a mean gap
       that the interval did not set
   * - top_switch_twice
     - a start before initialization, then a second start while each of
       three switches runs under traffic
     - a start that is not refused, a switch that does not end
   * - top_train_idle, top_train_idle_single
     - periodic training asked for while every rank is awake and the
       power job is idle
     - ``train_phy_req`` still high, no periodic training step, a rank not
       awake at the step
   * - top_train_timeout_single
     - a training acknowledge long after TRAIN_TIMEOUT at bring-up
     - STATUS.init_error not set, no init_done interrupt after the late
       acknowledge, CNT_TRAIN_TIMEOUT against the late steps seen
   * - top_commit_live_single, top_mr4_bound_single, top_refresh_ab_single,
       top_refresh_p2b_single, top_sr_exit_switch_single,
       top_switch_in_train_single, top_switch_pd_sr_single,
       top_switch_twice_single, top_train_in_pd_single,
       top_train_in_switch_single
     - the test of the same name on the single build, for its cover points
     - as the full-build test
   * - cmdq_full_ecc
     - cmdq_full with ``ecc_on`` high, the testbench playing kmc_ecc
     - unit reference of line versions
   * - unit_dp_rl_bound
     - RL 255 with one RD every two cycles, so 128 reads are in flight
     - tag, beat, data or response of a return out of command order, a
       missing return, fewer reads in flight than the test sets
   * - unit_dp_long_rl
     - 70 reads at a fixed RL of 150
     - as unit_dp_rl_bound
   * - unit_dp_ecc_log
     - read beats with injected word faults through the ECC decode
     - return beats, corrected and uncorrectable counts, and the logged
       word and entry against a reference decoder
   * - unit_ram_1r1w
     - each RAM wrapper (64x64, 32x46, 128x64 tiles and flops)
     - read data against a reference image
   * - csr_store_race
     - a routine that calls one MRW word twice while the store is written
     - a refused write that changes the routine, one run that executes
       the word two ways, a write with the engine idle that ends with
       PSLVERR
   * - axi_port_decerr_count
     - FIXED bursts beyond the mapped capacity
     - CNT_DECERR against the lines failed up to two cycles before

Tests outside make ci
---------------------

The long top-level tests of ``PERF_TESTS`` run in ``make perf``. The
utilization tests keep their 100,000-cycle windows there. Each requirement,
corner case and review row that a moved test checks keeps at least one test
in ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 26 36 38

   * - moved test
     - what it checks
     - test that stays in make test
   * - top_perf_seq_ab, top_perf_random_ab, top_perf_mix_ab
     - the three utilization targets with all-bank refresh
     - top_perf_seq, top_perf_random, top_perf_mix (the same targets with
       per-bank refresh), top_refresh_ab
   * - top_perf_seq_ecc, top_perf_random_ecc, top_perf_mix_ecc
     - the three utilization targets with ECC
     - top_perf_seq, top_perf_random, top_perf_mix for the targets,
       top_latency_ecc for the ECC latency
   * - top_sr5
     - rewrite of every line with only correctable errors after a scrub
       pass
     - unit_ecc_scrub, top_dr10, top_sr1 (scrubber)
   * - top_sr6
     - scrub reads meeting sparse partial writes
     - top_dr10, top_sr1, top_ecc_rmw_double
   * - top_dr9
     - DR-9, stall watchdog and drain with ECC and full queues
     - unit_ecc_cache (DR-9)
   * - top_ecc_errors
     - DR-12, counters and log of injected errors
     - top_ecc_rmw_double (DR-12 and the partial-write corner case),
       unit_ecc_code
   * - top_urgent_ranks
     - urgent refresh on both ranks at once, refresh deadline
     - unit_ref, top_dr5, top_dr8, top_sr3, and the net's deadline in every
       test
   * - top_refresh_pb, top_refresh_p2b
     - per-bank and per-2-bank refresh counts and rotation
     - unit_ref, top_dr7_pb, top_dr7_p2b
   * - top_found_livelock_long
     - the livelock case of top_found_livelock for 120,000 cycles at
       another seed
     - top_found_livelock (20,000 cycles)

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 58

   * - id
     - tests
     - check that fails
   * - DR-1
     - sched_unit, bank_unit, formal-kmc_sched, top_dr1, top_pick_hazards,
       top_trace_faw
     - pick legality assertion of kmc_bank, proof that no illegal command
       issues, the net on back-to-back row hits and ACT, PRE and RD at
       minimum timings
   * - DR-2
     - cmdq_full, unit_dp, top_dr2
     - transaction model on re-reads of 16 just-written lines with the write
       queue above wm_high
   * - DR-3
     - cmdq_full, top_dr3
     - transaction model on merged narrow writes at WL 2 while writes drain
       at full rate
   * - DR-4
     - sched_unit, top_dr4
     - a read behind a narrow write, or the mirror write, not answered within
       20,000 cycles
   * - DR-5
     - sched_unit, top_dr5
     - refresh count and gap per bank at 4x, the polled bank never
       refreshed, the net's deadline
   * - DR-6
     - unit_ref, pwr_unit, top_sr3, top_switch_ref_postponed
     - unit refresh model through SRE and SRX, the net's deadline across
       switches in top_sr3, the refresh count per rank across switches in
       top_switch_ref_postponed
   * - DR-7
     - unit_ref, top_dr7_pb, top_dr7_p2b
     - refresh count per rank against elapsed intervals, rotation order
   * - DR-8
     - unit_ref, top_dr8
     - refresh count and gap per bank after pull-ins and a 1x to 4x change
   * - DR-9
     - unit_ecc_cache, top_dr9
     - stall watchdog and drain limit with ECC and full queues
   * - DR-10
     - top_dr10
     - transaction model on writes to lines being scrubbed, and the test
       fails if no write met a scrub read in flight
   * - DR-11
     - unit_ecc_cache, top_dr11
     - audit of at least 256 stored check bytes, transaction model on both
       halves after evictions
   * - DR-12
     - unit_ecc_code, top_ecc_rmw_double, top_ecc_errors,
       top_forward_poison, top_forward_poison_2
     - SLVERR of the poisoned word, CNT_ECC_UNCORR and ECC_ERR_INFO, reads
       and partial writes queued behind the poisoned write, and reads
       forwarded from a merged entry with a poisoned word (SLVERR on that
       beat, no count, log or interrupt; the test fails if none is forwarded)
   * - DR-13
     - sched_unit, top_latency, top_latency_pd
     - metric ``idle_ar_to_act``, a PRE of the sampled bank after the idle
       time. From power-down (11 cycles, printed as ``pd_ar_to_act``) no
       target is stated
   * - DR-14
     - axi_port_full, top_dr14, top_decerr
     - transaction model on bursts across holes and the capacity limit,
       CNT_DECERR at least the lines sent
   * - DR-15
     - bank_unit, pwr_unit, formal-kmc_bank, top_dr15
     - the net after a low to high switch with a one-cycle PHY lock, exact
       switch cost, and the proof that a swap finds every interval run out
       and every bank closed
   * - SR-1
     - top_sr1, top_sr1_aimed
     - transaction model. top_sr1 fails if no write reached a line while
       its scrub read was queued, and top_sr1_aimed if fewer than 20 did,
       or if CNT_SCRUB_CORR and CNT_SCRUB_DROP do not add up to the scrubs
       that found a corrected word
   * - SR-2
     - top_sr2
     - transaction model, ECC_ERR_INFO must stay empty
   * - SR-3
     - unit_ref, top_sr3, top_switch_live
     - the net's deadline and the rotation after granularity changes
   * - SR-4
     - unit_ecc_cache, top_sr4
     - stall watchdog with a dirty cache and the fastest scrub
   * - SR-5
     - cmdq_full
     - unit line-version reference on merges behind waiting reads. Note
       that top_sr5 is the scrub write-back test and does not cover this row
   * - SR-6
     - sched_unit, top_trace_pbr2act
     - tpbR2act arc of the net and checker. top_trace_pbr2act fails unless
       at least 20 ACTs to another bank follow a REFPB within tpbR2act + 8
       ticks
   * - ER-1
     - unit_ecc_cache, top_er1
     - one check-byte read on the PHY per cold check-byte line read twice
       in consecutive grants
   * - ER-2
     - unit_ref, top_er2, top_er2_2
     - CNT_REF_POSTPONED and CNT_REF_PULLIN against the counts that the
       debt at the start of each cycle gives, with grants placed in the
       cycle of an interval
   * - ER-3
     - top_perf_seq, top_perf_random, top_perf_mix and their ``_ab`` and
       ``_ecc`` forms
     - utilization metrics against the targets
   * - ER-4
     - sched_unit, top_pick_hazards, top_pick_hazards_2,
       top_pick_hazards_single, top_pick_hazards_single_2
     - pick legality and the flag reference of sched_unit on a slot freed
       and taken again in one cycle. top_pick_hazards fails unless each of
       its aims is reached at least 20 times, among them a row miss sent
       just as a row hit to another bank frees its entry
   * - ER-5
     - unit_ref, formal-kmc_ref, top_set1_refresh, top_switch_debt
     - unit refresh model of the payment in all three granularities, the
       proof that a paying rank asks for urgent REFAB to bank 0, the net's
       deadline across switches that convert the granularity
   * - ER-6
     - none
     - worked by hand (about 644 cycles against 600), listed in the
       README's known issues
   * - ER-7
     - sched_unit, sched_unit_4, sched_unit_7, sched_unit_16,
       sched_unit_23, sched_unit_24, sched_unit_37, sched_unit_39
     - the wait of every capped request against the bound of the
       specification. Only the directed case of sched_unit (capped reads
       beside a capped write stream) fails without the capped order

Without a passing test
----------------------

* ``make synth`` fails on the whole full build (-174.2 ps WC setup while its floorplan
  repair was still running), and
  ``make pnr`` fails with three of its twelve present layouts missing setup
  and twenty runs without a layout on the present tree.
* A REF0 COMMIT that lowers P while a switch closes the ranks is paid by
  REFAB before SRE and can take the switch past 600 cycles. No test aims
  at it.
* A switch that starts with debt far above P under all-bank refresh pays
  one tRFCab per REFAB (review row ER-6). Per-bank debt +31 is no longer
  reached with legal timing sets, because the granularity conversion keeps
  refresh time.
