# Kamancheh-DMC

Kamancheh-DMC is an LPDDR5X-class memory controller. It has four 256-bit
AXI4 ports and two x16 channels of two ranks with 16 banks each, and runs
one controller clock at half the DRAM command clock (575 MHz for
9,200 MT/s). It ends at a PHY command interface of its own definition with
two command slots per cycle. The RTL is Verilog-2005, and the checkers and
testbench are SystemVerilog with a C reference model over DPI.

```
 AXI port p (x4)                           channel c (x2)
 +------------------------------+         +--------------------------------------+
 | kmc_axi_port                 |  lines  | kmc_cmdq   64 read / 32 write CAM    |
 |  split, kmc_map x2           |-------->|   -> kmc_sched -> kmc_bank -> PHY    |
 |  W line buffer, B order      | kmc_arb |   kmc_ref        kmc_dp (data)       |
 |  read reorder buffer         |<--------|   kmc_ecc (check bytes, scrubber)    |
 +------------------------------+  beats  +--------------------------------------+
 kmc_pwr (power-down, self-refresh, training, frequency switch)
 kmc_init (microcode)     kmc_csr (APB registers)
```

| build | wrapper | file list | ports | channels | ranks | ECC |
|---|---|---|---|---|---|---|
| full | `kmc_full` | `rtl/kmc_full.f` | 4 | 2 | 2 | yes |
| single-channel | `kmc_single` | `rtl/kmc_single.f` | 1 | 1 | 2 | no |

The specification is `doc/interface.rst`. The unit interfaces are in
`doc/units.rst`, the ordering rules in `doc/ordering.rst`, the plan review
in `doc/design_review.rst`, and the verification trace and the conditions
of each run in `doc/verification.rst`. Software uses the register header
`sw/kmc_regs.h`.

## Features

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, exclusive accesses served as normal, per-line decode errors and
  per-ID ordering of R and B, with an 8-line W buffer and a 32-line read
  reorder buffer split in one RAM half per channel.
- Programmable address map with XOR hashing of channel, bank group and bank,
  a capacity check and ECC holes.
- QoS arbitration with classes, urgency, aging and token-bucket regulators,
  reprogrammable live through shadow and commit.
- Per channel, a 64-entry read CAM and a 32-entry write CAM with forwarding,
  merging, write-after-read and write-after-write order, and entries
  reserved for inline ECC.
- First-ready oldest-first scheduling with age caps, urgency, watermark
  direction changes and idle close, one row and one column command per
  cycle. Capped requests of both queues are served in the order they were
  capped, within a wait bound that the specification states.
- Bank timing for every relation of the specification in ticks, with two
  timing sets and a swap that waits for every counter to run out, every
  relation to meet the new set and every bank to be closed.
- All-bank, per-bank and per-2-bank refresh with postponement, pull-in,
  per-target ages and MR4 rate changes, carried across a frequency switch.
  Once a switch or a training job has closed a rank, owed refresh is paid
  by REFab, one rotation each.
- Idle power-down and self-refresh per rank, software self-refresh,
  periodic training, and a frequency-switch sequencer that moves both
  channels between the two timing sets under live traffic.
- Inline SEC-DED (72,64) ECC in the full build, with check bytes in one
  eighth of each row, a 32-line check-byte cache per channel in
  register-file macros, read-modify-write of partial words with poison,
  per-beat SLVERR, an error log and counters, and a scrubber.
- Microcode initialization with MRW tables and training steps, and an APB
  register file with shadow and commit, event and error counters and W1C
  interrupts.

## Build and test

Continuous integration runs `make ci` through `.ci/run`. The stages run one
after the other, each to its end, and the target fails if any stage fails.
`JOBS` (all cores by default) sets how many builds, tests and mutants run
side by side.

| target | what runs | in `make ci` |
|---|---|---|
| `lint`, `elab` | Verilator `-Wall` and slang on both builds, every RTL file as Verible formats it, Yosys with slang (no latch, loop, undriven or multiply driven net) | yes |
| `test` | every unit test and the top-level tests, directed and random on fixed seeds, on testbenches that count lines, branches and cover points | yes |
| `coverage-check` | merges the counts of `make test` per build and checks 90% of lines and branches per module, the exclusions of `dv/cover/exclusions.tsv` and the cover points of `dv/cover` | yes |
| `formal` | the SymbiYosys proofs of `dv/formal` | yes |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree | yes |
| `perf` | the long top-level tests (the `_ab` and `_ecc` utilization variants and eight long corner tests) | no |
| `coverage` | every test of `make test` and `make perf` again, with toggle counts as well | no |
| `model` | the Murphi ordering models (Debian package rumur) | no |
| `synth`, `pnr`, `gls` | ASAP7 synthesis of both builds to floorplan timing, layout of every unit of both builds, gate-level replay | no |

Every test is also a make target of its own (`make top_perf_seq`). Each
requirement checked by a test of `make perf` keeps a test in `make test`,
as listed in `doc/verification.rst`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and boolector, Python 3, g++, GNU make and ccache (which
`.ci/run` installs from Debian when it is missing). The flow targets use
OpenROAD-flow-scripts with the ASAP7 platform, and `make gls` uses Icarus.

## Results

### Performance

Full build unless the test name ends in `_single`, refresh on, utilization
over 100,000-cycle windows. Each test fails if its target is missed. With
ECC, check-byte transfers count as bus time.

| figure | target | measured | make target |
|---|---|---|---|
| idle AR accept to ACT on the PHY | at most 6 cycles | 6 | `top_latency`, `top_latency_single`, `top_latency_ecc` |
| PHY read data to R beat, no ECC | at most 4 cycles | 4 | `top_latency`, `top_latency_single` |
| PHY read data to R beat, ECC | at most 6 cycles | 6 | `top_latency_ecc` |
| sequential 64-byte reads | 90% | 99.0% | `top_perf_seq` |
| sequential 64-byte reads, all-bank refresh | 90% | 95.4% | `top_perf_seq_ab` |
| sequential 64-byte reads, ECC | 90% | 94.7% | `top_perf_seq_ecc` |
| random reads over all banks of both ranks | 65% | 85.9% | `top_perf_random` |
| random reads, all-bank refresh | 65% | 79.2% | `top_perf_random_ab` |
| random reads, ECC | 65% | 66.0% | `top_perf_random_ecc` |
| random 2:1 read/write mix | 55% | 73.1% | `top_perf_mix` |
| random 2:1 read/write mix, all-bank refresh | 55% | 67.7% | `top_perf_mix_ab` |
| random 2:1 read/write mix, ECC | 55% | 56.7% | `top_perf_mix_ecc` |
| frequency switch cost beyond PHY lock and tXSR | at most 600 cycles | 121 | `top_switch_cost` |
| switch cost with refresh back on at a lower P, after ages ran with refresh off and were converted to per-bank | at most 600 cycles | 233 (single build 232) | `top_switch_debt`, `top_switch_debt_single` |
| switch cost right after a granularity change | at most 600 cycles | 164 (single build 105) | `top_set1_refresh`, `top_set1_refresh_single` |
| AR accept to ACT with the rank in power-down | none stated | 11 | `top_latency_pd` |

Latencies are the differences of the cycle numbers of the two events. An
idle controller has no request queued, the target bank closed, its rank
awake, the port's token bucket not empty, the channel's traffic not held
and no refresh, MR4 poll or maintenance command on the channel.

The `_ab` and `_ecc` tests run in `make perf`, the others in `make test`.
Every figure was measured on the present tree.

### Formal proofs

`make formal` proves the arcs of the timed Petri net (DRAMPyML: A Formal
Description of DRAM Protocols with Timed Petri Nets, sections on the Petri
net model and its analyses) at reduced size, with a cover task that must
reach the precondition of every property. A failed, undecided or timed-out
task fails the target.

| make target | size | engine | properties | time |
|---|---|---|---|---|
| `formal-kmc_bank` | rank 0, banks 0 and 4 (two bank groups), timings up to 12 ticks, tFAW up to 24, tRFC up to 16 | k-induction, depth 16 | no ACT to an open bank, tRCD, tRAS, tRP, tRC, tRRD, at most four ACTs in tFAW (binding: five ACTs fit in the window), REFab only with the rank closed, REFpb and REFp2b only to closed banks, tRPpb and tRPab before every refresh and tRRD before REFpb and REFp2b, PRE only to an open bank, tRFCab and tRFCpb before the next ACT, ACT alone in its cycle, no PDE or SRE with a bank open, a swap only with every interval run out and every bank closed, every relation judged by the timing set in force at its later command, also across a swap | 111 s |
| `formal-kmc_bank_col` | the kmc_bank harness, column timings up to 12 ticks | k-induction, depth 12 | RD and WR only to an open bank, a rank in power-down or self-refresh takes only PDX or SRX, tCCD_L and tCCD_S, tWTR_L and tWTR_S, tRTW, tRTP and tWR before PRE, tpbR2act, tpbR2pbR, tMRW, tMRD, tMRR, tXP, tXSR, tRFCab before any command, tCKE, tSR, a swap only with these intervals run out | 55 s |
| `formal-kmc_bank_ranks` | bank 0 of both ranks | k-induction, depth 12 | tCCD_R and tRTW between ranks | 24 s |
| `formal-kmc_sched` (with kmc_bank) | two read and two write entries, rank 0, banks 0 and 1, refresh, MR4 poll and maintenance requests as free inputs | k-induction, depth 16 | every pick under its ready flag and outside the masks, no traffic pick while the switch hold is up, no maintenance command but PDX and SRX while a refresh of its rank is urgent or due, and every row property of kmc_bank on the PHY slots of the loop | 185 s |
| `formal-kmc_ref` | full size, refresh intervals up to 16 ticks | k-induction, depth 8 | urgent only with a request, positive debt always requested, a due refresh requested at any debt, urgent at the postponement or age limit, no request in self-refresh, rotation one target per grant, a paying rank asks for urgent REFab to bank 0 | 16 s |
| `formal-kmc_pwr_channel` | both ranks, short idle times | PDR | an idle PDE or SRE only right behind the PREA of its rank, no PDE or SRE with a refresh of the rank about to turn urgent, an idle entry only once the channel's data has drained, no command of our own while a routine owns the ranks, REFab payment only after the rank's own PREA, a command of our own that waits behind a due refresh withdrawn and none but PDX and SRX presented for a rank whose refresh was due, power-down and self-refresh reached within the idle time plus 14 cycles of quiet with the rank ready | 162 s |

Times are wall times from the last `make ci`. Harnesses, assumptions and
what the proofs leave out are in `doc/verification.rst`.

### Mutants

`make mutants` applies each deliberate test bug of `dv/mutants/mutants.tsv`
(drawn with `dv/mutants/draw.sh` over every unit) to a copy of the tree and
runs its smallest killing test, which may be a proof. Rows 66 and 71 to 82
were written by hand against the kmc_bank proofs: each loosens one arc of
the timed Petri net by a tick or removes it (the activate window, tRPpb,
tRPab and tRRD before a refresh, the open bank of PRE, RD and WR, and the
power-down and self-refresh states), and each is killed by `formal-kmc_bank`
or `formal-kmc_bank_col`, except row 73 (tRRD before REFpb), which the unit
case `bank_rrd_unit` kills. The table has 56 rows, 37 in control and 19 in
data logic. Rows 21 and 70 left it when the lines they mutated were removed
or rewritten. Rows 62 to 64 (channel and top-level wiring) are killed by
top_bursts_single, each on a single-build testbench of its own, in 200 to
267 s of the 900 s limit.

| result in the last `make ci` | rows |
|---|---|
| killed | 48 |
| survived, proved equivalent by eqy (`make equiv`, rerun by `make mutants`) | 4 |
| survived, proved equivalent by a SymbiYosys miter (`make equiv`, rerun by `make mutants`) | 3 |
| waived, with the reason in the table | 1 |

### Synthesis

`make synth` takes both builds whole through the OpenROAD flow on ASAP7 to
floorplan timing at 1739 ps with the WC and BC corners, from
`syn/config.mk` and `syn/constraint.sdc`, first kmc_full and then
kmc_single. `make synth UNIT=<module>` takes one module with the
parameters and port budgets of the full build, and `BLOCK=single` with
those of the single build. The target fails on a negative worst setup or
hold slack at either corner, and on a missing or unreadable report. Hold is
repaired at floorplan (`syn/floorplan_hold.tcl`) as well as after clock
tree synthesis, because register-file write pins loaded straight from a
flop or an input miss hold by a few ps there with ideal clocks.

| build (`make synth`) | cells | area (um2) | macros | WC setup | WC hold | BC setup | BC hold | worst setup endpoint |
|---|---|---|---|---|---|---|---|---|
| kmc_full | 1,128,935 | 155,775 | 82 | -66.6 ps | +2.6 ps | +840.8 ps | +2.4 ps | `u_ecc/cand_wait_reg` of channel 0 |
| kmc_single | 393,553 | 53,430 | 16 | +37.0 ps | +2.6 ps | +872.3 ps | +8.5 ps | `u_sched/row_cmd_bank` |

Every net between two units splits the cycle between its driver and its
receiver, and both unit runs check their own side. The driver's output must
settle within its share, so its output delay is the receiver's share, and
the receiver takes the driver's share as its input arrival. Before each run
Yosys reads the full build with its hierarchy, and `syn/port_budget.py`
follows every input of the unit back through the wrappers to the unit
output, flop, register file or top-level port that drives it, over every
instance of the unit, and writes the port delays of the run into its build
folder (`make port-shares UNIT=<module>` alone).

| driver of the net | driver share | receiver share |
|---|---|---|
| output straight from a flop or a synchronous RAM read, as Yosys finds it | 15% | 85% |
| output straight from register-file read data | 25% | 75% |
| combinational output | its row in `syn/port_budget.tsv` | its row |
| combinational output without a row | 70% | 30% |
| port of the whole build | 30% | 70% |

Where wrapper logic lies between the driving unit and the input, 10% is
added to the driver's share, and the written file marks such inputs as
glue.

Hold is agreed in the same way. Every input has a minimum delay of 20 ps
and every output one of -20 ps, so an output must change no earlier than
20 ps after the edge, which is what the input it drives assumes. The ports
of the whole build make the same agreement. From clock tree synthesis on,
the minimum delays are taken against the clock at one of the unit's own
flops.

Reset is not timed before clock tree synthesis, because the reset net gets
its buffer tree only when placement repairs its fanout. From clock tree
synthesis on (`syn/cts.tcl`), `rst_n` is timed through its tree, with a
30% maximum and a 20 ps minimum input delay, to the register data pins and
to the ready outputs that it gates.

The flops of the neighbouring units sit on the same clock tree. We assume
that the tree of the whole build balances every sink, so the maximum port
delays are taken against a virtual clock (`clk_ports`) whose source latency
is the unit's own insertion delay, and `clk` has the same ideal latency
until clock tree synthesis. `syn/config.mk` sets the figure from the middle
of the WC range of the unit's last layout (kmc_pwr 111 ps, kmc_arb 149 ps,
kmc_init 216 ps, kmc_bank 283 ps, kmc_axi_port 310 ps, kmc_axi_port_split
119 ps), and every other unit keeps 130 ps.
Worst slack is taken over the paths to flops and the paths to outputs.

With the port budgets and the present constraints, on the present tree:

| unit (`make synth UNIT=...`) | cells | area (um2) | macros | WC setup | WC hold | BC setup | BC hold | worst setup endpoint |
|---|---|---|---|---|---|---|---|---|
| kmc_cmdq_count | 247 | 33 | 0 | +19.1 ps | +67.7 ps | +147.1 ps | +23.6 ps | `wr_count_reg` |
| kmc_axi_port_split | 1,530 | 190 | 0 | +45.3 ps | +44.8 ps | +133.8 ps | +23.5 ps | `run_offset` (WRAP window mux) |
| kmc_bank_tset | 4,716 | 657 | 0 | +152.3 ps | +13.5 ps | +211.1 ps | +17.6 ps | `timing_active` (from a flop) |
| kmc_pwr | 2,125 | 264 | 0 | +65.6 ps | +17.2 ps | +77.4 ps | +8.7 ps | `ref_freeze` (`rank_sr` passed through) |
| kmc_bank | 29,656 | 3,878 | 0 | +23.7 ps | +21.2 ps | +204.7 ps | +21.1 ps | `act_ok_next` (65% share) |
| kmc_ref | 13,568 | 1,531 | 0 | +138.8 ps | +2.6 ps | +204.7 ps | +12.1 ps | `ref_type` (from a flop) |
| kmc_csr | 19,564 | 2,561 | 0 | +42.1 ps | +17.7 ps | +111.1 ps | +8.7 ps | `store_index` (40% share) |
| kmc_axi_port | 74,256 | 10,405 | 12 | +25.9 ps | -30.0 ps | +198.6 ps | -30.0 ps | `u_rob/s1_channel_reg` |
| kmc_sched | 105,025 | 11,979 | 0 | +34.7 ps | +21.2 ps | +203.2 ps | +21.1 ps | `row_cmd_type` (pick register) |
| kmc_arb | 6,309 | 805 | 0 | +157.6 ps | +22.3 ps | +213.6 ps | +22.8 ps | `grant_req` (from a flop) |
| kmc_init | 20,807 | 2,868 | 0 | +160.5 ps | +31.3 ps | +215.0 ps | +23.2 ps | `mrr_result` (from a flop) |
| kmc_dp | 84,065 | 12,461 | 13 | +120.8 ps | -30.0 ps | +204.1 ps | -30.0 ps | `upd_words` (70% share, no row) |
| kmc_dp_read | 16,335 | 2,271 | 0 | +1.1 ps | +2.6 ps | +77.4 ps | +9.0 ps | `fwd_want` (35% share) |
| kmc_dp_write | 33,503 | 5,153 | 12 | -166.2 ps | +2.6 ps | +7.8 ps | +5.8 ps | `slot_mask_of_rmw` (35% share) |

kmc_axi_port contains both splitters, kmc_map, the W buffer and the read
reorder buffer, so the path from the read splitter through the map into the
channel FIFOs and the reorder buffer is timed whole there. The hold figures
of kmc_axi_port and kmc_dp (the register-file write address of the reorder
buffer, and `rd_issue_lcol` into a register file of kmc_dp_ecc, each reached
from an input without logic) were taken before hold was repaired at
floorplan, and neither was run again since.

kmc_cmdq (99,125 cells, +0.2 ps WC) and kmc_ecc (59,011 cells with four
fakeregfile_64x64 macros per channel cache, +1.3 ps WC) were last
synthesized with 30% port delays on every port and are not rerun with the
port budgets.

### Layout

`make pnr UNIT=<module>` continues one module through placement, clock
tree, routing and the final reports, from the same config, SDC and port
budgets, and `BLOCK=single` takes it with the single build's parameters.
Slack is on the final database with extracted parasitics, over the paths to
flops and to outputs, and reset paths are reported apart. A unit run fails
on a negative worst setup or hold slack at either corner, on a router DRC
count above zero, on a signal net without a wire in the final database and
on a design with `rst_n` but no timed reset path. Cells include the buffers
and clock tree that the flow adds and leave out fill and tap cells.

About 60,000 cells take 18 GB to route, so neither build is laid out whole.
Plain `make pnr` lays out every unit of both builds, one after another
(`PNR_JOBS` runs several at once where memory allows), prints the result of
each and fails if any unit fails. The units and the modules they contain:

| laid out as | contains |
|---|---|
| kmc_axi_port, kmc_ecc, kmc_bank, kmc_ref, kmc_arb, kmc_pwr, kmc_init, kmc_csr | the whole unit |
| kmc_cmdq_rd_cam, kmc_cmdq_wr_cam, kmc_cmdq_age, kmc_cmdq_hazard, kmc_cmdq_issue, kmc_cmdq_count | kmc_cmdq (98,000 cells) but its own logic |
| kmc_sched_queue, kmc_sched_summary, kmc_sched_direction, kmc_sched_bypass, kmc_sched_close, kmc_sched_row, kmc_sched_refresh | kmc_sched (104,000 cells) but its own logic |
| kmc_dp_read, kmc_dp_write, kmc_dp_rmw, kmc_dp_ecc | kmc_dp (84,000 cells) |
| kmc_axi_port, kmc_arb, kmc_pwr, kmc_init, kmc_csr, kmc_dp_read, kmc_cmdq_count with `BLOCK=single` | the units whose parameters differ in the single build |

The own logic of kmc_cmdq (about 4,000 cells) and kmc_sched (about 5,000)
and the wrappers (kmc_top, kmc_top_ports, kmc_top_channels, kmc_channel,
kmc_channel_queues) lie in no unit layout and are timed by `make synth`
only. The write side of kmc_sched_queue (32 entries) and of kmc_cmdq_age
are laid out at the read side's 64 entries.

Units with thousands of pins have their own floorplans in `syn/config.mk`.
Their pins are placed three tracks apart on a core whose utilization is
lowered until the pins reach every side (kmc_bank 35%, kmc_cmdq_rd_cam 20%,
kmc_cmdq_wr_cam 45%, kmc_cmdq_age 10%, kmc_cmdq_hit 7%, kmc_cmdq_hazard
5%). The single build's kmc_pwr keeps the flow's two-track spacing, because
one track apart its pins met `clk` with two metal spacing faults. The clock
tree insertion is reported on the final database.

Layouts with the port budgets and the present constraints, on the present
RTL of each unit (every run has 0 unrouted nets):

| unit (`make pnr UNIT=...`) | cells | area (um2) | utilization | WC setup (worst / total) | WC hold | BC setup | BC hold | DRC | insertion WC / BC | wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| kmc_cmdq_count | 303 | 39 | 61% | +7.6 / 0 ps | +72.3 ps | +106.3 ps | +42.5 ps | 0 | 65 to 76 / 31 to 36 ps | 2 min |
| kmc_axi_port_split | 1,557 | 199 | 53% | +62.7 / 0 ps | +60.6 ps | +121.6 ps | +34.8 ps | 0 | 111 to 128 / 52 to 61 ps | 5 min |
| kmc_bank_tset | 6,110 | 771 | 59% | +72.4 / 0 ps | +35.0 ps | +240.8 ps | +27.6 ps | 0 | 131 to 151 / 66 to 77 ps | 24 min |
| kmc_pwr | 2,297 | 284 | 55% | +34.2 / 0 ps | +30.9 ps | +63.2 ps | +21.5 ps | 0 | 103 to 122 / 51 to 60 ps | 6 min |
| kmc_ref | 12,677 | 1,510 | 50% | +90.1 / 0 ps | +34.0 ps | +242.5 ps | +21.3 ps | 0 | 120 to 144 / 67 to 84 ps | 41 min |
| kmc_csr | 20,117 | 2,672 | 52% | +9.1 / 0 ps | +33.2 ps | +95.8 ps | +25.4 ps | 0 | 157 to 179 / 87 to 103 ps | 30 min |
| kmc_axi_port | 73,157 | 10,932 | 52% | +11.1 / 0 ps | +60.5 ps | +151.8 ps | +20.3 ps | 0 | 210 to 328 / 131 to 198 ps | 113 min |
| kmc_bank | 29,720 | 4,062 | 37% | +0.7 / 0 ps | +33.6 ps | +300.1 ps | +22.2 ps | 0 | 205 to 236 / 123 to 143 ps | 152 min |
| kmc_init | 19,543 | 2,901 | 51% | +8.9 / 0 ps | +40.5 ps | +297.7 ps | +29.1 ps | 0 | 168 to 193 / 96 to 112 ps | 193 min |
| kmc_arb | 8,071 | 957 | 60% | +3.4 / 0 ps | +35.8 ps | +269.3 ps | +27.0 ps | 0 | 126 to 146 / 65 to 76 ps | 72 min |
| kmc_sched_close | 4,079 | 549 | 53% | -716.1 / -4,134.7 ps | +76.3 ps | -428.6 / -2,488.4 ps | +46.5 ps | 0 | 120 to 138 / 61 to 73 ps | 28 min |
| kmc_sched_refresh | 676 | 62 | 69% | -538.2 / -2,040.9 ps | +80.3 ps | -338.5 / -1,315.6 ps | +37.0 ps | 0 | none | 4 min |
| kmc_arb, `BLOCK=single` | 1,330 | 178 | 61% | +142.2 / 0 ps | +31.2 ps | +286.6 ps | +24.8 ps | 0 | 108 to 126 / 51 to 60 ps | 15 min |
| kmc_pwr, `BLOCK=single` | 1,437 | 181 | 57% | +34.5 / 0 ps | +29.5 ps | +63.3 ps | +21.6 ps | 0 | 111 to 127 / 52 to 60 ps | 7 min |
| kmc_cmdq_count, `BLOCK=single` | 301 | 39 | 57% | -2.0 / -2.0 ps | +70.3 ps | +103.2 ps | +41.8 ps | 0 | 66 to 77 / 31 to 37 ps | 4 min |

kmc_axi_port was laid out before hold was repaired at floorplan, which now
adds hold buffers at its reorder buffer's write address, and it has not been
laid out since. On every other unit of the table the floorplan repair finds
no hold to fix. kmc_sched_close and kmc_sched_refresh miss because their
outputs have no rows in `syn/port_budget.tsv`, so each takes 70% of the
cycle on top of the share of its driver. kmc_sched_refresh has no flops.

Reset paths of the same layouts, from `rst_n` through its tree:

| unit | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|
| kmc_cmdq_count | +1,040.9 ps | +72.3 ps | +1,101.5 ps | +44.4 ps |
| kmc_axi_port_split | +241.7 ps (to `s_axi_axready`) | +93.7 ps | +344.8 ps | +53.5 ps |
| kmc_bank_tset | +271.5 ps | +41.6 ps | +707.4 ps | +31.1 ps |
| kmc_pwr | +783.4 ps | +70.5 ps | +963.6 ps | +44.2 ps |
| kmc_ref | +522.7 ps | +99.2 ps | +853.4 ps | +55.8 ps |
| kmc_csr | +35.8 ps | +86.4 ps | +113.5 ps (to `apb_pready`) | +47.8 ps |
| kmc_axi_port | +14.9 ps | +80.4 ps | +391.2 ps (to `s_axi_arready`) | +43.3 ps |
| kmc_bank | +0.7 ps (to `u_tset/timing_active`) | +82.7 ps | +454.4 ps | +52.4 ps |
| kmc_init | +8.9 ps | +126.4 ps | +514.3 ps | +66.0 ps |
| kmc_arb | +3.4 ps (to `wrreq_ready`) | +55.5 ps | +351.1 ps (to `rdreq_ready`) | +37.5 ps |
| kmc_sched_close | +597.5 ps | +76.3 ps | +869.5 ps | +46.5 ps |
| kmc_arb, `BLOCK=single` | +243.5 ps (to `wrreq_ready`) | +79.4 ps | +493.2 ps | +49.8 ps |
| kmc_pwr, `BLOCK=single` | +750.2 ps | +71.9 ps | +960.8 ps | +44.6 ps |
| kmc_cmdq_count, `BLOCK=single` | +997.0 ps | +70.3 ps | +1,084.4 ps | +42.5 ps |

No unit of kmc_cmdq, kmc_dp, the other units of kmc_sched, kmc_ecc and the
single build's kmc_axi_port, kmc_init, kmc_csr and kmc_dp_read has a layout
on the present tree (see Known issues). The earlier layouts of
kmc_cmdq_issue (-68.2 ps WC), kmc_cmdq_hazard (-174.4 ps) and kmc_cmdq_hit
(-114.9 ps) were taken on older RTL and constraints.

Hold repair keeps the flow's default limit of 20% of the instances, except
in kmc_axi_port_rob, kmc_dp_write and kmc_ecc (`syn/repair_limit.tcl`),
whose register-file write pins sat at 170 to 260 ps of clock tree in their
last layouts.

### Gate-level simulation

`make gls` records every port of kmc_single in a Verilator run of
top_gls_single and replays the inputs on the synthesized netlist in Icarus
with the ASAP7 cell models, once from unknown flops and with seeds 1, 2
and 3 for the start values of the flops that have no reset. The outputs are
compared in every cycle. On the netlist of the present tree (46,860 flops)
all four replays match the RTL recording in all 3,223 cycles and end in
`GLS PASSED`. At reset release in cycle 10 none of the 19,910 flops with a
reset is unknown. Of the 26,935 flops without a reset, 25,138 are unknown
when every flop starts unknown, and 768 with each of seeds 1, 2
and 3. The flop classes and the unknowns traced are in
`doc/verification.rst`.

### Coverage

The tests of `make test` count lines, branches and the cover points of
`dv/cover` (Verilator line and user coverage, C++ at `-Og`), and the
`coverage-check` stage of `make ci` merges the counts per build with
`dv/coverage.py`. A unit test counts for the single build only when its name
ends in `_single`. Every module must reach 90% of its lines and branches,
every exclusion of `dv/cover/exclusions.tsv` must exclude something and
give its reason, and every cover point must be hit or excluded with its
reason. A failed test that is not a listed known issue fails the stage, and
the counts of a listed one are left out.

| build | lines | branches | lowest modules | cover points not hit |
|---|---|---|---|---|
| full | 560/562 (99.6%) | 1057/1058 (99.9%) | kmc_ecc_scrub 90.0% of lines, kmc_dp_rmw 93.8% of lines, kmc_pwr_channel 97.5% of branches | `kmc_cmdq_cover.read_cam_full` is excluded (see Known issues) |
| single | 489/489 (100%) | 836/837 (99.9%) | kmc_pwr_channel 97.5% of branches | none |

`make coverage` runs the tests of `make perf` as well and adds toggle
counts, which have no target and slow a test six to seven times.

### CI time

A clean-clone `.ci/run` (`make ci JOBS=8`) with an empty HOME passed every
stage in 1,716 s and 11,074 s of CPU time. Pinned to two cores, on an earlier tree with
5,712 s of CPU time in `make ci`, it took 3,193 s. The present tree has not
been run on two cores.

| stage | wall | CPU | wall on two cores, earlier tree |
|---|---|---|---|
| static (`lint`, `elab`) | 109 s | 275 s | 82 s |
| `test` (174 passed) | 813 s | 6,396 s | 2,085 s |
| `coverage-check` | 2 s | 2 s | 1 s |
| `formal` | 194 s | 740 s | 179 s |
| `mutants` (48 killed, 7 proved equivalent, 1 waived) | 598 s | 3,661 s | 846 s |

## Known issues

Every test of `make test` and the 14 tests of `make perf` pass on the present tree.

- A REF0 COMMIT that lowers P while a switch closes the ranks takes effect at once, as the specification says, so the ranks pay REFABs of tRFCab each before SRE. Under all-bank refresh at a 4x rate this took one switch of a live-change seed to 1,085 cycles against 600 on the tree before the urgent-soon flag of kmc_ref was registered. The seed passes on the present tree because the run no longer meets the case. top_switch_commit_p and top_switch_commit_p_single aim a COMMIT at the close and the pre routine of a switch but do not measure its cost.
- A switch whose ranks owe refresh far above P after a COMMIT pays one tRFCab per REFAB, so a debt of four or more above P under all-bank refresh exceeds the switch cost by itself (worked by hand).
- A REFAB payment leaves every age at 0 with debt as low as -L, so with L = P x (targets per rotation - 1), for example per-bank refresh at P = 1 and L = 15, the last banks of the next rotation have no margin to the deadline (found by reasoning, no test).
- Refresh that turns urgent again between the close of a switch and SRE is still paid by per-bank refreshes. Paying it by REFab too raised the cost in top_live_changes from 122 to 279 cycles for one switch, so it was not kept.
- A rank that a microcode routine puts in power-down stays there until the routine takes it out (interface specification, section Microcode), and its refresh cannot be placed meanwhile. A routine that keeps a rank in power-down past its refresh deadline therefore misses the deadline. The maintenance hold covers commands only, so it does not help here (found by reasoning, no test).
- The maintenance hold can delay the refresh of the other rank. kmc_pwr_channel holds one command at a time and loads the PREA of an idle entry before the rank is free of tRFCab. If the refresh of that rank turns urgent meanwhile, the scheduler holds the PREA behind the REFAB, and the PDX of the other rank, in power-down with its own refresh urgent, cannot be loaded until the PREA is taken. In a directed single-build run near the edge of the refresh rule this took the oldest bank of the other rank from 1.19 to 1.87 rotations, and with tXP at 60 ticks to its deadline. The same held PREA keeps the traffic of the channel held. The mend (load the entry PREA only once the rank is ready, or let a PDX of the other rank pass) changes kmc_pwr and was not made, because it needs the whole builds synthesized again (found by review and a directed run that is not in the test list).
- When the refresh of a rank is due as the close step of a switch or training job starts, the close PREA waits until the rotation has served it, and under all-bank refresh the PREA then waits tRFCab after the REFAB. Under per-bank refresh that rank is paid by per-bank refreshes down to P - 1 rather than by REFab, so it can fall due again during the pre routine, whose commands and the SRE then wait for it. This adds to the switch cost near the edge of the refresh rule (found by review, not measured). Letting the close PREA pass instead puts tRPab in front of the next urgent REFAB, which broke the debt ceiling at P = 1.
- In the cycle after a refresh grant the request of kmc_ref is down, so an ACT or a column command to the rank can still be picked then, because the scheduler blocks traffic by the urgent request alone. An ACT to the next per-bank target then delays its refresh by tRAS and tRP (found by review, no test). Maintenance commands wait by `ref_due` in that cycle, which names no bank.
- A maintenance command of one rank still goes ahead of an urgent refresh of the other rank in the row pick, one slot per command. The 16-tick margin of the refresh rule covers the row commands of the other rank (found by review).
- Repeated idle power-down entries of one rank can starve the other rank under all-bank refresh at P = 1 near the edge of the refresh rule: each entry holds the channel while its PREA waits for tRFCab, and each interval wakes the rank again. A directed single-build run reported a port with 17 open transactions and no response for 40,000 cycles, on the tree before and after the maintenance hold (not in the test list).
- The exit from power-down (tCKE and tXP), an ACT to another bank before an urgent REFPB (tRRD), and an MR4 poll before every refresh when REF1 is 0 or 1 are not in the service time S of the refresh rule (found by reading).
- While one rank enters power-down or self-refresh, the traffic of the whole channel is held from the decision until the PDE or SRE is taken, so the other rank also waits for the entry (a few cycles, longer when a refresh of the entering rank is due).
- REF0 P = 0 is forbidden by the specification rather than handled: every target is then at its age limit, refresh never pauses, and a rank that wants an idle entry holds the traffic of the other rank until a new request arrives (found by reading, no test).
- `make synth UNIT=kmc_axi_port` and `make synth UNIT=kmc_dp` failed on -30.0 ps of hold before clock tree synthesis at register-file write pins that an input reaches without logic. Hold is now repaired at floorplan, and neither run was repeated, nor was kmc_axi_port laid out again. Its last layout, without the floorplan repair, met setup and hold (+11.1 ps and +60.5 ps WC).
- The CPU time of `make ci` rose from 6,447 s to 11,074 s with the timing changes of kmc_sched, kmc_cmdq, kmc_ecc and kmc_dp (the 64 by 64 order matrix of the scheduler queue builds and runs slower in Verilator), measured on a shared machine. At the ratio of the last two-core run, a two-core machine would take about 100 minutes, close to the 120-minute limit (estimated, not run).
- `make synth` fails on the full build: -66.6 ps WC setup at `u_ecc/cand_wait_reg` of channel 0 after the floorplan timing repair, from -224.7 ps before it, with 14 endpoints still failing (the write-after-write flags of the channel 1 write CAM at -29.5 ps among them). The path starts at the update queue head of kmc_dp_ecc, selects the slot mask of kmc_dp_write (`upd_words`), sets the check-byte valid bits of the entry in kmc_ecc and ends in the next-cycle candidate lookup, about 40 cells. Hold meets at both corners (+2.6 ps WC, +2.4 ps BC). The whole single build passes (+37.0 ps WC setup, +8.5 ps BC hold).
- kmc_cmdq meets setup at its own boundary by only +0.2 ps and kmc_ecc by +1.3 ps, both with the old 30% port delays, and kmc_ecc lost 129 ps in its split because the read-modify-write queue head crosses the `kmc_ecc_intq` boundary twice.
- Timing hazards found by reading are not yet measured in the whole build: the token update of kmc_arb, the release path of the read reorder buffer, the address map feeding the take and pops of a port in one cycle, the `wake` hint from the AXI valids to kmc_pwr_channel, and R data from the RAM to the port outputs.
- The clock tree insertion figure of each unit assumes that the tree of the whole build balances every sink. Units without a layout keep 130 ps.
- The combinational shares of `syn/port_budget.tsv` come from reading the RTL, and the flat 10% for wrapper logic likely understates the SEC-DED decoder into kmc_dp_read and kmc_map into kmc_axi_port_rob. The rows of kmc_cmdq, kmc_ecc and kmc_sched were written before their rework and have not been revisited. The `s_axi_axready` row of kmc_axi_port_split was raised from 50% to 55% after its layout missed by 15.5 ps, because a unit run puts an input and an output buffer on that feed-through, and kmc_axi_port_wbuf, whose `aw_fire` it drives, has no run with the port budgets.
- The hold figures of the kmc_cmdq submodules were taken with the earlier 5% minimum port delays, which did not check hold across a unit boundary, and those units have not been run again with the present constraints.
- `make pnr` fails. Of its 32 unit runs, 12 have a layout on the present tree and flow: 9 pass, and kmc_sched_close (-716.1 ps WC), kmc_sched_refresh (-538.2 ps WC) and the single build's kmc_cmdq_count (-2.0 ps WC) miss setup. kmc_ecc, kmc_sched_queue, kmc_sched_summary, kmc_sched_direction, kmc_sched_bypass, kmc_sched_row, kmc_dp_read, kmc_dp_write, kmc_dp_rmw, kmc_dp_ecc, kmc_cmdq_rd_cam, kmc_cmdq_wr_cam, kmc_cmdq_age, kmc_cmdq_hazard and kmc_cmdq_issue, and the single build's kmc_axi_port, kmc_init, kmc_csr and kmc_dp_read, were not laid out on the present tree for lack of time and memory. kmc_axi_port was not laid out again after the floorplan hold repair. A layout of kmc_ecc with the new candidate lookup was stopped in clock tree synthesis, where its repair started from -264.5 ps at the `int_req` outputs.
- The submodules of kmc_sched and kmc_dp that are laid out alone have no rows in `syn/port_budget.tsv` for their combinational outputs. In kmc_sched every such output takes 70% of the cycle, which its receiver inside kmc_sched also assumes, so kmc_sched_close and kmc_sched_refresh miss by design of the default rather than by their logic. kmc_dp_rmw and kmc_dp_ecc are not units of `syn/port_budget.py`, so the receivers of their outputs take the glue share of the flops behind them while their own runs give those outputs 70%, and the two sides of those nets do not add up.
- kmc_dp_write misses at its own boundary by 166.2 ps WC (`make synth UNIT=kmc_dp_write`), on `slot_mask_of_rmw` and `slot_mask_of_upd`, whose slot inputs arrive at 25% and pass a 32-way select. kmc_dp_read meets by only +1.1 ps on `fwd_want`. kmc_dp whole meets with +120.8 ps but has 84,000 cells.
- The own logic of kmc_cmdq and kmc_sched and the logic of the wrappers are timed only in the whole builds at floorplan and have no layout.
- kmc_bank (+0.7 ps), kmc_arb (+3.4 ps) and kmc_init (+8.9 ps) meet setup in layout by a few ps, on reset and ready paths. Their layouts measured 205 to 236, 126 to 146 and 168 to 193 ps of WC clock tree, while `syn/config.mk` keeps 283, 149 and 216 ps from their earlier layouts.
- 15 flops of the kmc_single netlist are named only by number and match no RTL register, so `make gls` does not check them for reset.
- The microcode engine does not hold its commands while `dram_reset_n` is low, so a routine command between RESET 0 and RESET 1 is placed on the PHY. The specification makes it a firmware rule.
- A timing set swap waits until the quiet time since every counter ran out covers each relation that the new set lengthens, rather than the time left per counter, so a switch to longer intervals can wait longer than its relations need (the REFAB case of top_found_switch_tset: a switch cost of 224 cycles, 188 without the wait).
- A rewrite of the set not in force between two swaps is covered by the proofs of `make formal` at their reduced sizes only. The top-level test of it passes because a REFAB is then far older than any tRFCab that the refresh rule allows.
- The transaction model judges every byte on its own and keeps no order between ports, so it accepts a line mixed from two writes. Whole-line order is checked only by top_found_wrap, top_found_wrap_order and the line counts of top_found_wrap_lines.
- The read form of top_found_wrap_order met the race on the earlier RTL in only 3 of its 12 rounds (port 1 one to three cycles ahead), so a change of grant timing can move the race outside its sweep. Its write form met it in 12 of 24 rounds.
- The protocol checker keeps open banks and timing stamps across a DRAM reset, which is right only while RESET appears in the initialization routine alone.
- The testbench counts a REFab payment by the debt that its own count of elapsed intervals gives, and the C model keeps debt only in the tests that tell it L. Beyond the converted debt after the first switch of top_switch_debt, nothing compares the model's debt with the design's.
- The unit test and the C model of kmc_ref compute the debt after a granularity conversion with the design's own formula, so only the testbench's per-bank age count checks the conversion independently.
- At top level an SRE is checked against the age of its rank's targets only. An SRE placed while debt is at P is caught by pwr_unit alone.
- Of the partial-write livelock with ECC only the page cause was changed. The direction logic and `wr_wait_rd` are as before, on an argument that holds on reading, and top_found_livelock (20,000 cycles in `make test`) and top_found_livelock_long (120,000 cycles in `make perf`) drain every burst.
- The capped-wait bound of the specification grows by 2 x Tcol for every MR4 poll, so the seven sched_unit seeds pass it with the old scheduler as well; only the directed case of capped reads beside a capped write stream fails without the capped order.
- The proof `formal-kmc_sched` takes 185 s in `make ci` but took 327 s at a load of about 30, against the 600 s limit of each proof, and timed out once at a load of 33.
- The new state and refresh properties of kmc_bank are proved at rank 0 with two banks only, and not in the kmc_sched proof.
- Mutant rows 62 to 64 each build a whole single-build testbench (about 320 s of CPU), so on a loaded machine they can exceed the 900 s limit of a mutant run and count as not killed.
- Mutant rows 10, 15 and 20 are still proved equivalent by SymbiYosys miters of the mutated unit, not by eqy or mcy as the requirements name. Row 15 holds only under the APB protocol, which eqy cannot assume, and at a load of about 30 eqy proved row 20 in 460 s and did not finish row 10 in 600 s, against 10 s and 64 s for their miters.
- Rows 6, 10, 14 and 38 are equivalent only where the consumer reads the mutated field, with its valid (row 6 also with an MRW or MRR in the slot, row 10 with an MRW). In the cycle after a reset the raw port differs, so eqy proves rows 6, 14 and 38 with that port replaced by the field as a bound observer passes it on.
- `make coverage`, which adds the tests of `make perf` and toggle counts, was last run on an earlier tree and takes about two hours at `JOBS=3`, because toggle counts slow a test six to seven times.
- kmc_cmdq.v is 939 lines, of which about 250 are logic and the rest ports, declarations and instance connections.
- The duplicates scan still finds 465 pairs in rtl/ and 290 in dv/. In rtl/ they are port lists that Verilog-2005 makes every module declare, the connections of sibling instances that share nets, and per-slot register code for different state in kmc_axi_port_rob and kmc_axi_port_wbuf. In dv/ they are mostly port declarations and test steps of the same shape on other signals, plus a few exact repeats not yet shared: stimulus pulses on different signals, end-of-test lines, the PHY slot decode loop of tb_kmc_bank and tb_kmc_sched, the kmc_dp instance of its two testbenches, and the reset and configuration steps of boot() that top_found_uc_power and top_found_scrub_init each repeat with their own routine.
- The testbench cannot be shrunk by hierarchical Verilation with Verilator 5.052, because parameterized blocks are inlined again, binds are applied twice and the testbench reads the kmc_ref debt and the write count by hierarchical name.
- The vector rewrite of the W line buffer (kmc_axi_port_wbuf) is shown equal only by identical unit-test logs on their seeds, because a Yosys equivalence run left 1,846 cells unproven.
- top_sr1 reaches the race of SR-1 only one to four times a run and not at all at seeds 195 to 197 (it runs at seed 204), because the column direction gives way to a queue with ready entries and its stimulus does not aim at the race. top_sr1_aimed reaches it 106 to 110 times a run at every seed tried.
- top_sr1_aimed only reports a raced scrub line whose write-back still reached the bus (about one in 106, data correct), because the specification allows that for a write that arrives between the write-back entry and the scrub read and bounds no such window.
- The scrub bound is not proved; top_sr6 does not exercise its interval term (its 48-cycle interval does not hold the scrubber back), which top_sr6_interval does at a 1024-cycle interval.
- The ECC rules are stricter than the ordering models, because partial-word writes never merge, an entry with a read-modify-write is not forwarded from before its merge, and new check bytes wait for every earlier read rather than reads of the same line.
- The immediate-assertion forms of the checkers in `dv/checkers`, among them those of kmc_pwr and kmc_ecc, have not been run in SymbiYosys, only the property modules of `dv/formal`.
- The formal proofs leave out timings beyond the proof ranges, and the column, mode-register and exit relations are proved with the second rank idle, and across ranks only tCCD_R and tRTW at bank 0 of each rank, because a proof of all of them at both ranks took about three times the CPU time.
- The kmc_sched proof leaves the column timing fields free and proves only the row properties of kmc_bank.
- The 16-tick margin in the refresh rule of the specification matches the slack of the refresh checker and has not been proved.
- No top-level test drives the merge behind a waiting read of the ordering models (`NAIVE_MERGE_WAIT`, plan review row SR-5); only the unit test cmdq_full does, and the top-level counterexample tests reach their meetings with aimed or random traffic rather than replaying the model traces.
- The test `top_live_rate_limit_single` runs on the single build only. Its full-build run at seed 267 missed its own reach check (a rank turns urgent by age before the debt step), and the per-bank form of the case has no test.
- The shared free-slot search of kmc_axi_port_wbuf relies on the entry and burst tables having the same depth (8), which a comment states and nothing checks.
- `make lint-format` checks `rtl/*.v` only, so the include files of rtl/ (`kmc_defs.vh`, `kmc_ecc_columns.vh`, `kmc_csr_merge.vh`, `fakeregfile_model.vh`) are not format-checked.
- No test of `make test` fills the 64-entry read CAM of a channel in the full build, so the cover point `kmc_cmdq_cover.read_cam_full` is excluded there with that reason. The ECC and all-bank random tests of `make perf` do not fill it either, while an earlier `make coverage` run over the full list did.
