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

Two builds come from one RTL:

| build | wrapper | file list | ports | channels | ranks | ECC |
|---|---|---|---|---|---|---|
| full | `kmc_full` | `rtl/kmc_full.f` | 4 | 2 | 2 | yes |
| single-channel | `kmc_single` | `rtl/kmc_single.f` | 1 | 1 | 2 | no |

The specification is `doc/interface.rst`, the unit interfaces are in
`doc/units.rst`, the plan review is `doc/design_review.rst`, and the
register header for software is `sw/kmc_regs.h`.

## Build and test

The test command, run by continuous integration through `.ci/run`:

```
make ci
```

`make ci` runs its stages one after the other, each to its end so that one
failure does not hide another, prints the time of each stage, and fails if
any stage fails. `JOBS` (all cores by default) sets how many builds, tests
and mutants run side by side, and how many C++ jobs compile a top-level
testbench.

| stage | make target | what runs |
|---|---|---|
| static | `lint`, `elab` | Verilator `-Wall` and slang on both builds, and Yosys with slang (no latch, loop, undriven or multiply driven net) |
| test | `test` | every unit and top-level test, directed and random on fixed seeds |
| formal | `formal` | the SymbiYosys proofs of `dv/formal` (below) |
| mutants | `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of the survivors that the table marks as proved |

`.ci/run` misses its 60-minute target on two cores. We ran it on a clean
clone pinned to two cores (`taskset -c 0,1`, `JOBS=2`) while other work
used the other six cores and most of the memory. Static took 120 s, test
4,584 s and formal 273 s. The mutant stage was stopped after 31 minutes
with 40 of its 41 active rows run, two of them (rows 30 and 31) at the
900 s limit of a mutant build while the machine was out of memory, so the
whole run comes to more than 114 minutes. In the test stage the top-level
simulations took 2,724 s of one core in all, and the C++ compile of the
full testbench alone took 45 minutes of wall time, because Verilator put
its code into two files, one per build job. The testbench build now has a
fixed 16 files (`TB_GROUPS`), and with them the full testbench compiled in
25 min 13 s on two cores (44 CPU minutes). The two-core run has not been
repeated since. A clean-clone `.ci/run` of the present tree on all eight
cores (`JOBS=8`) took 34 min 44 s (static 107 s, test 1,535 s, formal
157 s, mutants 284 s) and 148 minutes of user CPU time, against the target
of about 15 minutes. The full testbench alone took 19 minutes of it to
compile, because a few of its 16 C++ files are far larger than the rest.

The build is arranged for a machine with few cores:

- The top-level tests start longest first (`TOP_FIRST` in `dv/tests.mk`).
  While `tb_full` compiles, the second job slot compiles `tb_single` and the
  unit testbenches and runs their tests.
- Verilator's start-up code (its Slow files) is compiled at `-O0`, the unit
  testbench models at `-O1` and the top-level testbench models at `-O2`,
  except in the instrumented builds of `make coverage`, which stay at
  `-O1`.
- Every C++ compile goes through ccache, with its cache in `build/ccache`.
  A mutant build then recompiles only the files that its line changes,
  because the test stage has already compiled the unchanged testbench. Unit
  testbenches compile one file at a time for the same reason, as Verilator
  joins the files of a parallel build into a few large ones.
- The equivalence proof of a surviving mutant runs in that mutant's own job
  slot.

`make coverage` builds its own instrumented testbenches in `build/cover`,
runs every test on them and reports line, branch and toggle coverage per
module with `dv/coverage.py`, and the hit count of every functional cover
point. It is not a stage of `make ci` yet (see Known issues). `make model`
runs the Murphi ordering models outside continuous integration (Debian
package rumur).

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and boolector, Python 3, g++, GNU make and ccache (which
`.ci/run` installs from Debian when it is missing).

### Formal proofs

`make formal` proves the arcs of the timed Petri net (DRAMPyML: A Formal
Description of DRAM Protocols with Timed Petri Nets, sections on the Petri
net model and its analyses) on four units at reduced size. Each unit has a
harness in `dv/formal/` and a property module `dv/formal/kmc_<unit>_prop.sv`
that holds every property twice: as concurrent SVA, bound into the unit in
every simulation that compiles the module, and as the immediate assertion
that SymbiYosys reads. Every property has a cover of its precondition, and
the cover task must reach all of them. A failed, undecided or timed-out task
(600 s) fails the target. The whole target took 3 min 54 s of one core.

| unit | size | engine | properties |
|---|---|---|---|
| kmc_bank | rank 0, banks 0 and 1, timings up to 12 ticks (tFAW 20) | k-induction, depth 16 | no ACT to an open bank, tRCD, tRAS, tRPpb and tRPab, tRC, tRRD, at most four ACTs in tFAW, no PDE or SRE with a bank open, a swap only with every interval of the set it replaces run out, and with every bank closed when the rank is in self-refresh |
| kmc_sched with kmc_bank | two read and two write entries, rank 0, banks 0 and 1 | k-induction, depth 16 | every row and column pick under its ready flag and outside the masks, no ACT or column pick while the switch hold is up, and all kmc_bank properties on the PHY slots of the loop |
| kmc_ref | full size, refresh intervals up to 16 ticks | k-induction, depth 8 | urgent only with a request, positive debt always requested, urgent at the postponement or age limit, no request in self-refresh, command type from the set in force, rotation one target per grant |
| kmc_pwr_channel | both ranks, pd_idle up to 3, sr_idle up to 6, PHY data 2 cycles after the command | PDR | an idle PDE or SRE is presented only right behind the PREA of its rank, and power-down and self-refresh are reached within the idle time plus 11 cycles of quiet, not counting grant waits |

The harnesses assume only interface rules on the unit's inputs, each named
in a comment. The main ones are the scheduler's pick rules (for kmc_bank),
timing sets written only while inactive, a swap asked only with the rank in
self-refresh, one job step at a time held until done, and grants only of
what is asked. Helper assertions state that banks outside the reduced set
stay closed and that a rank in power-down or self-refresh has no bank open.

### Mutants

`make mutants` applies deliberate test bugs, drawn with
`dv/mutants/draw.sh` over every unit and kept in `dv/mutants/mutants.tsv`.
Rows 12, 16, 32 and 42 left the table because their lines are gone (row 42
with the hold count of the write CAM, which now adds a hold by selecting an
incremented copy). Rows 33 to 41 and 60 to 65 were drawn over the files
that the splits of the register file, bank, command queue, data path,
channel and top level created.
Each row of an active unit (`dv/mutants/active.txt`) is applied to a copy of
the RTL and run against its test. Survivors of rows 6, 10, 14, 15, 20, 38 and 65 are proved equivalent by
SymbiYosys miters (`make equiv`, rerun by `make mutants`). Two rows are
waived. Row 13 is equivalent by analysis (the reserved-entry index is read
only while a reserved entry is free), but its miter no longer finishes in
8 minutes since the command queue gained the ECC insert paths. Row 29
changes only the choice of cache entry, which the specification leaves
open, because the cache still fills each line whose check bytes are not
valid. Row 36 came out of the draw with the same line and fault as row 5.

### Coverage

`make coverage` builds instrumented testbenches in `build/cover`, runs every
test of `make test` on them, and reports per module and build with
`dv/coverage.py` into `build/cover/coverage/full.txt` and `single.txt`, with
the uncovered points in `<build>_missed.txt`. `make coverage-merge` writes
the reports again from the data already there, for example after one test
has been run again with `BUILD=build/cover`. Only the RTL is counted
(`dv/cover/kmc_cover.vlt`). Note that Verilator counts a line point per
statement block, so the line figures count blocks, not source lines.

A top-level test counts for the build of its testbench. A unit test counts
for the single build only when its name ends in `_single`, because the
others are built with the parameters of the full build. The target is 90%
of the lines and 90% of the branches of every module in each build, and
every cover point hit. The report also fails on:

* a test without its `.dat` file (a failing simulation writes none, so
  `make coverage` fails while a test of Known issues fails),
* a unit test whose data holds no RTL point,
* a module of `rtl/kmc_<build>.f` that is absent from the data,
* a cover point of `dv/cover` that is absent from the data,
* a row of `dv/cover/exclusions.tsv` that excludes no uncovered point.

A line, branch or cover point is excluded only by a row of
`dv/cover/exclusions.tsv` with its reason. The covers of the formal
property modules are not counted as cover points. The functional cover
points are SVA `cover property` statements in one module per unit under
`dv/cover/`, bound to that unit's ports and registers:

| cover module | bound to | points |
|---|---|---|
| `kmc_bank_cover` | `kmc_bank` | every command under each timing set, PDE, PDX, SRE and SRX per rank |
| `kmc_pwr_cover` | `kmc_pwr` | every switch step with traffic queued and with the queues empty, training requested while idle, in power-down and during a switch, refused switch starts |
| `kmc_ref_cover` | `kmc_ref` | refresh granted at debt 0, P - 1 and P, and debt at the pull-in limit, per granularity |
| `kmc_cmdq_cover` | `kmc_cmdq` | read CAM and write CAM full, no entry left for the arbiter |
| `kmc_sched_cover` | `kmc_sched` | write queue crossing each watermark in both directions, direction changes |
| `kmc_axi_port_cover` | `kmc_axi_port` | reorder buffer full, W buffer full, read and write decode errors, exclusive reads and writes |
| `kmc_dp_cover` | `kmc_dp` | a forwarded beat with a poisoned word, a partial write that poisons a word |
| `kmc_dp_ecc_cover` | `kmc_dp_ecc` | clean, corrected, uncorrectable and poisoned against read, partial write and scrub (full build only) |
| `kmc_csr_cover` | `kmc_csr_apb` | PSLVERR for an unlisted offset, a read-only register, the active timing set, the map after initialization and the store while busy |
| `kmc_init_cover` | `kmc_init` | training acknowledge past TRAIN_TIMEOUT |
| `kmc_top_cover` | `kmc_top` | reset in mid-traffic, in mid-switch and in self-refresh, each followed by an access in the first cycle after reset |

#### Measured

`make coverage` has still not run to its end. The instrumented top-level
testbenches now compile at `-O1`, and `make coverage-build` builds the two
of them alone, so that they can be built under a lock before
`make JOBS=3 coverage` runs the tests. The instrumented tb_full built in
53 min 23 s of wall time (Verilator 205 s, C++ 2,977 s) with 28.5 minutes
of CPU time and a peak of 2.5 GB, at `JOBS=2` and a load average near 15.

A partial report of the full build was then taken by hand with
`dv/coverage.py` from the 20 unit tests and 45 of the 66 top-level tests
of that build, every one of which passed on the instrumented testbench.
The 21 left out are top_sr5 and top_switch_ref_postponed, which failed at
the time, and 19 long tests that had not run when the measurement was
stopped: the eight top_perf tests other than top_perf_random, top_refresh_ab, top_refresh_pb,
top_refresh_p2b, top_urgent_ranks, top_switch_live, top_ecc_errors,
top_dr9, top_dr10, top_sr1, top_sr6 and top_trace_pbr2act. In that
data every module of the full build is at or above 90% of its lines and
branches. The lowest are kmc_ecc_scrub (90.0% of lines), kmc_dp_rmw
(92.9% of lines), kmc_pwr_channel (97.2% of branches) and kmc_ref (97.6%
of branches). These 15 cover points were not hit: `refab_set0` of
kmc_bank, `ab_debt_zero` and `ab_pullin_limit` of kmc_ref, `read_cam_full`,
`train_while_idle`, `read_forward_poisoned`, `partial_corrected`, the
three scrub outcomes of kmc_dp_ecc, and all five points of kmc_csr (its
error cases are driven only by the csr unit test, whose testbench does not
bind the cover module). Most of the refresh and scrub points belong to
tests that were left out. The report also fails on five RAM modules of the
file list (kmc_ram_1p, the two fakeram7 macros and two fakeregfile macros)
that have no coverage data, which has not been looked into. There is no
top-level figure for the single build, because its instrumented testbench
was never built (one compiler process reached 10.0 GB). top_perf_random
took 461 s on the instrumented build.

We ran every unit test that counts for coverage on its instrumented build
(`BUILD=build/cover_units` with the coverage flags), and all 20 passed.
Reported by `dv/coverage.py` with the unit data alone, these modules are
below 90%:

| build | module | line % | branch % | toggle % |
|---|---|---|---|---|
| full | kmc_dp | no point | 50.0 | 81.3 |
| full | kmc_dp_ecc | 94.1 | 80.4 | 70.0 |
| full | kmc_dp_read | 100.0 | 87.5 | 99.8 |
| full | kmc_dp_rmw | 71.4 | 53.3 | 70.5 |
| full | kmc_ecc_scrub | 90.0 | 88.9 | 70.1 |
| single | kmc_cmdq | 100.0 | 82.3 | 60.8 |
| single | kmc_cmdq_rd_cam | 100.0 | 68.8 | 55.3 |

Every other module that a unit test reaches is at 90% or more of its lines
and branches in the full build. The misses of kmc_dp_rmw are the
read-modify-write sequence itself, which unit_dp does not drive, and the
misses of kmc_cmdq in the single build are the arms of internal (ECC)
requests. They are not excluded, because the single build has no
top-level data yet. The partial top-level data above brings every full
build module but kmc_channel_queues to target.

The cost of instrumentation was measured as follows, on 8 cores shared
with other jobs at a load average of 10 to 20:

| measurement | plain | instrumented |
|---|---|---|
| tb_full fast C++ (MB) | 121 | 117 |
| tb_full start-up C++ (MB) | 38 | 53 |
| tb_full build, `JOBS=2` | not finished after 75 min at `-O2` | 53 min 23 s at `-O1` |
| tb_single C++ compile, `JOBS=2` | not run | stopped after 26 min at `-O1`, one compiler process at 10.0 GB |
| kmc_cmdq unit model compile, one job, no ccache | not measured | 454 s at `-O1`, over 17 min at `-O2` (terminated while the machine was out of memory) |
| bank_unit run | 14.0 s | 17.2 s |
| cmdq_full run | 2.2 s | 4.8 s |
| axi_port_full run | 2.6 s | 6.6 s |

The unit runs were taken back to back. The top-level slowdown has not
been measured, because the plain tb_full had not finished compiling.

Instrumentation adds start-up code but no fast code to the top-level
model. With `-j 2`, Verilator joins the fast code of tb_full into two files
of about 55 source files each, and the compile time goes into those two
compiler processes. In the instrumented tb_single one of them grew to
10.0 GB, so it was stopped to keep the machine from running out of memory.

Toggle coverage keeps Verilator's default width limit of 256 bits. In the
kmc_dp unit model, line and branch coverage add 9% to the fast C++ and
toggle coverage another 40%, while a limit of 64 bits would remove only 5%
of it. Verilator 5.052 counts the toggles of a vector in one library call
per signal, so wide buses cost little, and RAM arrays get no toggle points.

The exclusions cover points that no stimulus can reach: functions that
Verilator folds at elaboration (the SEC-DED column function and
`counter_present`), the arm of `NUM_CHANNELS > 1` in kmc_map that a build
does not take, and in the single build the channel loops of kmc_axi_port
and the check-byte fill arm of kmc_cmdq_age.

## Features

Built, wired into both builds and tested at unit and top level:

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, exclusive accesses served as normal, per-line decode errors,
  per-ID ordering of R and B, an 8-line W buffer and a 32-line read reorder
  buffer with one RAM half per channel.
- Programmable address map with XOR hashing of channel, bank group and bank,
  capacity check and ECC holes.
- QoS arbitration with classes, urgency, aging and token-bucket regulators
  shared by both channels, reprogrammable live through shadow and commit.
- Per channel, a 64-entry read CAM and a 32-entry write CAM with forwarding,
  merging, write-after-read and write-after-write order, and reserved
  entries for inline ECC.
- First-ready oldest-first scheduling with age caps, urgency, watermark
  direction changes, idle close and a bounded MR4 poll wait, one row and one
  column command per cycle, and bank timing for every relation of the
  specification in ticks, with two timing sets and a swap that waits for
  every counter.
- Write data buffer, write data at the programmed latency, read return in
  command order, forwarding from the write buffer.
- All-bank, per-bank and per-2-bank refresh with postponement, pull-in,
  per-target ages in refresh intervals and MR4 rate changes, carried across
  a frequency switch and a change of granularity. An interval owed past the
  debt saturation raises a refresh-overrun error (counter, REF_ERR log and
  interrupt).
- Idle precharge power-down and self-refresh per rank, with the power-down
  exit started by the ports' ARVALID or AWVALID, software self-refresh,
  periodic training on the PHY's request, and the frequency-switch sequencer
  that moves both channels between the two timing sets under live traffic
  (kmc_pwr).
- Inline SEC-DED (72,64) ECC in the full build (kmc_ecc): check bytes in
  line columns 28 to 31 of each row, a 32-line check-byte cache per channel
  with per-byte valid and dirty bits, up to four check-byte write-backs in
  flight per channel through the write CAM, read-modify-write of partial
  words with poison, per-beat SLVERR, error log and counters, and a
  scrubber whose clean or dropped write-backs leave the queue without a
  command.
- Microcode initialization with MRW tables, training handshake and PHY
  ready wait, and the APB register file with shadow and commit, event and
  error counters, W1C interrupts and an error log.

## Measured results

Figures come from `make test` (full build unless the test name ends in
`_single`, 100,000-cycle windows for utilization, refresh on). Each test
fails if its target is missed. With ECC, check-byte transfers count as bus
time, and the share of the busy bus that carries AXI data is given beside
the figure.

| figure | target | measured | test |
|---|---|---|---|
| idle AR accept to ACT on the PHY | at most 6 cycles | 6 | top_latency, top_latency_single, top_latency_ecc |
| AR accept to ACT with the rank in power-down | none stated | 10 | top_latency_pd |
| PHY read data to R beat, no ECC | at most 4 cycles | 4 | top_latency, top_latency_single |
| PHY read data to R beat, ECC | at most 6 cycles | 6 | top_latency_ecc |
| sequential 64-byte reads, per-bank refresh | 90% | 96.7% | top_perf_seq |
| sequential 64-byte reads, all-bank refresh | 90% | 96.2% | top_perf_seq_ab |
| sequential 64-byte reads, ECC (useful share 87.4%) | 90% | 91.9% | top_perf_seq_ecc |
| random reads over all banks of both ranks, per-bank refresh | 65% | 86.1% | top_perf_random |
| random reads, all-bank refresh | 65% | 79.6% | top_perf_random_ab |
| random reads, ECC (useful share 50.0%) | 65% | 66.1% | top_perf_random_ecc |
| random 2:1 read/write mix, per-bank refresh | 55% | 73.1% | top_perf_mix |
| random 2:1 read/write mix, all-bank refresh | 55% | 67.5% | top_perf_mix_ab |
| random 2:1 read/write mix, ECC (useful share 50.0%) | 55% | 57.0% | top_perf_mix_ecc |
| frequency switch cost beyond PHY lock and tXSR | at most 600 cycles | 120 | top_switch_cost |

From power-down the ACT also waits for the PDX and tXP (9 ticks in the
example timing set). The exit starts on ARVALID, so the request pipeline
hides only part of it.

### Synthesis

`make synth` takes the whole full build (`kmc_full`) through the stock
OpenROAD flow on ASAP7 up to floorplan timing, at 1739 ps with the WC and
BC corners, from `syn/config.mk` and `syn/constraint.sdc`. Every port has
30% of the cycle as maximum and 5% as minimum input and output delay. The
reset is not timed before placement, because its net has no buffer tree
yet. `make synth UNIT=<module>` times one module alone with the same config
and SDC, so its inputs and outputs get the same 30% budgets. Arrays over
4,096 bits are built from the platform's register file macros, 72
fakeregfile_32x46 in the full build (see RAM macros in `doc/units.rst`).
Both targets run outside continuous integration. `syn/report.sh` prints
the cells, area and macros of every top-level instance and of the whole
design, and the worst setup and hold slack of each corner. It fails when a
report section is missing or a line cannot be read.

`make synth UNIT=kmc_single` runs the whole single build to floorplan
timing. Yosys with ABC took 14 min 51 s (ABC 710 s), and the floorplan step
with its repair 28 min 47 s, at a load average near 8. Slack is after the
floorplan repair step, with the 30% port budgets at the block's own ports
only:

| instance of kmc_single | cells | area (um2) | macros |
|---|---|---|---|
| kmc_axi_port | 53,794 | 8,221 | 4 |
| kmc_cmdq | 99,568 | 14,852 | 0 |
| kmc_sched | 57,309 | 6,142 | 0 |
| kmc_dp_write | 31,414 | 5,010 | 12 |
| kmc_dp_read | 12,600 | 1,776 | 0 |
| kmc_bank | 26,942 | 3,603 | 0 |
| kmc_init | 21,039 | 2,866 | 0 |
| kmc_ref | 12,085 | 1,360 | 0 |
| kmc_csr (apb, shadow, counters) | 15,364 | 2,004 | 0 |
| kmc_arb | 1,071 | 149 | 0 |
| kmc_pwr_channel | 723 | 88 | 0 |
| whole design | 334,601 | 46,359 | 16 |

| corner | worst setup | worst hold |
|---|---|---|
| WC | -243.3 ps | +47.3 ps |
| BC | +775.7 ps | -2.3 ps |

The worst setup paths end in kmc_sched (`cap_turn_reg`, `row_cmd_bank`,
`ref_grant`), so the scheduler pick is the path that holds the single
build back. The BC hold figure is before clock tree synthesis, which the
layout flow adds.

`make synth` of the full build (`kmc_full`) now gets through Yosys and ABC
in 48 min 37 s (ABC 2,268 s), with 1,181,790 cells and 163,392 um2 (38% of
it flops), while a CI run loaded six of the eight cores. Its floorplan step
had not finished when these notes were written, so it has no slack figure.

Slack is at the unit's own boundary after the floorplan repair step. The
runs shared the machine with other jobs, so wall times are two to seven
times the CPU times. ABC time is CPU time where it was measured.

| unit (`make synth UNIT=...`) | cells | area (um2) | macros | ABC | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| kmc_pwr | 2,055 | 255 | 0 | 7 s | +576.4 ps | +89.2 ps | +636.1 ps | +48.8 ps |
| kmc_arb | 6,309 | 805 | 0 | 18 s in Yosys | +7.2 ps | +89.2 ps | +368.2 ps | +49.1 ps |
| kmc_ref | 11,930 | 1,345 | 0 | 52 s | +69.9 ps | +69.6 ps | +672.4 ps | +46.4 ps |
| kmc_init | 20,961 | 2,894 | 0 | 34 s | +612.8 ps | +98.2 ps | +926.8 ps | +50.9 ps |
| kmc_axi_port_rob | 15,531 | 3,046 | 12 | 17 s | +23.6 ps | +37.0 ps | +913.9 ps | +37.0 ps |
| kmc_csr | 19,793 | 2,585 | 0 | 41 s | +531.4 ps | +88.2 ps | +964.7 ps | +48.2 ps |
| kmc_bank | 27,075 | 3,704 | 0 | 79 s | +519.2 ps | +80.4 ps | +882.2 ps | +55.2 ps |
| kmc_cmdq | 98,997 | 14,822 | 0 | 231 s | +0.6 ps | +69.6 ps | +410.4 ps | +46.8 ps |
| kmc_ecc | 136,463 | 18,670 | 0 | 490 s | -241.5 ps (repair not finished) | not reported | not reported | not reported |

kmc_bank was taken before it was split into submodules. kmc_pwr and
kmc_csr are taken with the parameters of the full build (two channels, four
ports). The worst setup path of kmc_pwr runs from the `init_maint_valid`
input to the `maint_mrd` outputs of the channel, both with port budgets, and
that of kmc_csr from the APB address register to the timing set shadow.
kmc_dp and kmc_axi_port have not been run alone with the current
SDC.

kmc_ecc (one channel, `CIDX_W` 5) is far above 60,000 cells. Its 23,432
flops hold 46% of the area, and most of them are the check-byte cache RAM.
The RAM is built as 32 byte lanes of 64 x 8 bits, and each lane is under
the 4,096-bit limit of kmc_ram_1r1w, so all 16,384 bits and their 64-way
read muxes stay in flops instead of going to a register file macro. The
valid and dirty bits of the 32 entries add another 4,096 flops. The
floorplan repair was stopped after 1,310 iterations with 541
failing endpoints, a worst slack of -241.5 ps at WC and a total of
-43,782 ps, so its hold and BC figures were not reported. The worst
endpoint is the `ecc_fill_now` output, and its start point was not read.
In the RTL that output depends in the same cycle on the grant inputs,
through the 32-entry tag compare, the encoded hit index and the valid bits
of the hit entry, so it has only the 40% of the cycle that the two port
budgets leave.

- kmc_cmdq used to stall ABC for over 40 minutes on about 78,000 gates.
  Every index into the entry arrays is now decoded once to a one-hot
  strobe, each entry chooses its next state in one place, and the age
  matrices take one-hot inputs, so Yosys and ABC together take 13.5 minutes
  of wall time. Flops are 42% of the area. The write CAM (about 40,000
  cells, dominated by its 32 x 64 older-read matrix and byte masks), the
  read CAM (24,000), the 64-entry read age matrix (20,000) and the 32-entry
  write age matrix (6,700) make up the rest.
- kmc_cmdq used to miss by 713.3 ps at WC before floorplan repair, with
  7,853 failing endpoints, all on the write side. The merge and forward
  decision of an insert is ready only after the line compare of the write
  CAM, at about 1,500 ps, and the write count, the free count, `bank_busy`,
  the write age matrix and every field of the write entries waited for it.
  The worst path went through the hold added to the source write and its
  release into `wrq_count`. The write CAM now claims the free entry from
  the insert select, so only the valid, ready and row-hit bits wait for the
  decision. An entry is released without the holds added in its cycle,
  holds, merges and the write count are added by selecting an incremented
  copy, and what a candidate write allows is found from registers before
  the compare. Before repair WC setup is now -245.1 ps on 306 endpoints,
  and the floorplan repair closes it with 234 resized cells. The worst
  endpoints are the ready bits of the write entries, behind the read CAM
  compare of a new write.
- kmc_ref finds the largest refresh age of a rank with a balanced tree of
  compare-and-select stages, four levels deep (it was a chain of 16 at
  -1926 ps). The path from the `timing_active` input through the refresh
  interval select and the minimum-interval clamp to the `step_ready`
  output missed by 22.8 ps, with 30% port budgets at both ends.
  `step_ready` is now registered, and the worst endpoints at WC are the
  MR4 poll counter and the refresh debt.
- kmc_sched misses by about 625 ps at WC (`make synth UNIT=kmc_sched`).
  A pick pipeline that looks up the per-entry bank flags one cycle ahead,
  with a shared matrix of older entries per class and the row sources
  resolved before one final select, reached -0.1 ps WC and 77,868 cells in
  one trial. A second trial, rebuilt with the scheduler split into eight
  submodules, reached -118.2 ps WC and 82,667 cells and passed sched_unit
  and the kmc_sched and kmc_bank proofs. Neither has been run through the
  top-level utilization and latency tests, so neither is in this design.

The reorder buffer releases beats from registers. A return sets its
present bit and the registered slot ready vector, the queue round robin
reads only registers, and stage 1 drives R directly while the R queue is
empty, so a return still reaches RVALID three edges later (checked by
`axi_port_full` and `axi_port_single`, and by the PHY data to R figures of
`top_latency`, `top_latency_single` and `top_latency_ecc`).

About 60,000 ASAP7 cells take 18 GB of this machine's 24 GB to route. The
full build is far above that, with two command queues of about 99,000
cells each, two check-byte caches (kmc_ecc) of about 136,000, four reorder
buffers of 15,500, two kmc_bank of 27,000 and two schedulers, so it can only
be laid out unit by unit.

### Layout

`make pnr UNIT=<module>` continues the synthesis run of one module through
placement, clock tree synthesis, global and detailed routing and the final
reports of the stock flow, from the same `syn/config.mk` and
`syn/constraint.sdc`, on two flow cores (`PNR_CORES`). `syn/pnr_corners.tcl`
reads the final database with its extracted parasitics at both corners, and
`syn/pnr_report.sh` prints the cells (fill and tap cells left out), area,
utilization, worst and total negative setup and hold slack per corner, the
router's DRC count, the wire length and the wall time summed over the flow
logs. It fails when a section is missing, a line cannot be parsed, or the
router log and its DRC report disagree on the count.

A unit alone brings every internal bus out as a pin. kmc_arb has 2,176
pins, and its core at 50% utilization has room for 1,692 at the default
spacing of two tracks, so `syn/config.mk` places pins one track apart.

| unit (`make pnr UNIT=...`) | cells | area (um2) | utilization | WC setup | WC hold | BC setup | BC hold | DRC | wire length (um) | wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| kmc_arb | 8,232 | 968 | 60% | +21.3 ps | +10.9 ps | +384.7 ps | +43.2 ps | 0 | 38,706 | 39 min |
| kmc_ref | 11,348 | 1,341 | 50% | +117.4 ps | +23.2 ps | +724.1 ps | +44.4 ps | 0 | 47,408 | 101 min |
| kmc_init | 20,204 | 2,970 | 51% | -10.0 ps | +29.5 ps | +340.6 ps | +38.1 ps | 0 | 116,951 | 80 min |

Slack is taken on the final database with the extracted parasitics and
propagated clocks, and no corner has a negative total. The cell count
includes the buffers and clock tree added by the flow (6,309 cells after
synthesis), and the wall time is summed over the logs of the steps that
produced the result, at a load average between 5 and 36 on 8 cores. The
worst setup paths of kmc_arb end at its rdreq_ready and wrreq_ready
outputs, which carry the 30% output budget.

The detailed route of kmc_arb peaked at 2.8 GB and reached zero violations
in its fifth iteration. The kmc_init row was taken before its store read
was registered. It missed setup at WC by 10.0 ps (total -14.5 ps) on the
`store_rd_data` outputs, which carry the 30% output budget, and its
detailed route peaked at 6.6 GB. kmc_init now drives `store_rd_data` from
a register, and kmc_csr presents the store address in the APB setup
cycle, so the read is ready in the access cycle as before. The layout of
the present kmc_init stopped during global routing and has not been run
again.

The detailed route of kmc_ref peaked at 3.7 GB and reached zero
violations in its sixth iteration, after 80 minutes. Its worst setup
endpoints at WC are refresh ages. kmc_pwr, kmc_csr, kmc_axi_port,
kmc_ecc, kmc_dp, kmc_bank, kmc_sched and kmc_cmdq have not been started.

Neither build can be routed whole on this machine. The full build is
described above. The single build holds one command queue (about 99,000
cells after synthesis), one kmc_bank (27,075) and one reorder buffer
(15,531), so it is also well above 60,000 cells.

### Gate-level simulation

`make gls` checks the single build on gates in two steps. First a Verilator
build of the top-level testbench, with `syn/gls/kmc_gls_trace.sv` bound
into kmc_single, runs top_gls_single (seed 251) and records every input
and output port of kmc_single once a cycle, 0.4 ns after the falling edge.
The run must print `TEST PASSED`, so the recorded outputs are those that the
reference model accepted. Then Icarus runs `syn/gls/kmc_gls_tb.v` on the
synthesized netlist (`1_2_yosys.v`) with the ASAP7 cell models of the
platform (`*RVT*.v` and `empty.v`) and the macro models of `rtl/`. It
applies the recorded inputs and compares the outputs every cycle. Handshake
and status outputs are compared in every cycle, and a payload only while its
valid is asserted, and a byte of write data only where its mask bit is
clear. The cell models hold their state in UDPs with no initial
value, so every flop starts unknown. When reset is released,
`syn/gls/kmc_gls_flops.py` lists every flop that synthesis mapped with a
synchronous reset and the testbench fails if any of them is still unknown.
Flops without a reset are counted and printed. The target passes on
`GLS PASSED`.

The replayed test is kept short because the netlist of kmc_single holds
334,601 cells, and top_bursts_single (37,156 cycles) already took 370 s to
replay on the RTL in Icarus. top_gls_single (test `gls_mix`) boots the
controller and then runs 300 random AXI reads and writes (lengths 1 to 8,
every burst type, narrow and unaligned, with valid and ready backpressure)
on one port. While they run, 12 rounds of APB reads of ID and STATUS and
live commits of new SCHED0 and SCHED1 values, each read back, are made. The
recording must start at cycle 0, because the replay starts every flop
unknown and needs the whole boot. Reset is held for the first 10 cycles,
and the register programming with its read-back and the init routine end at
cycle 1,393 (the init routine itself takes 186 cycles). The whole test is
3,167 cycles, and the model checks 782 responses (147 reads of 629 beats
and 153 writes).

We made the netlist with `make gls-synth UNIT=kmc_single` and ran
`make gls` to its end on it. It prints `GLS FAILED`.

| step | result |
|---|---|
| `make gls-synth UNIT=kmc_single` | 334,601 cells, 60 min wall time (31 min CPU) on a loaded machine, 1.0 GB peak |
| flops in the netlist | 43,308, of which 16,578 have a synchronous reset and 26,730 have none |
| recording run of top_gls_single | `TEST PASSED`, 3,167 cycles, 1.7 s |
| Icarus compile of the netlist | 78 s, 3.8 GB peak |
| replay in Icarus | about 45 s to load, then about 10 cycles a second, 1.3 GB peak, about 6 min in all |
| flops unknown when reset is released (cycle 10) | 1,192 of the 16,578 with a reset, 24,770 of the 26,730 without |
| cycles compared | 3,167, of which 3,147 differ (cycle 20 to the end) |

The first difference is at cycle 20, where `phy0_cmd_valid[1:0]` reads
`xx` on gates and was recorded as `00`. It stays unknown in every later
cycle, so the replay never matches after it. The testbench prints only the
first 20 differing cycles, so the other outputs that go unknown later have
not been listed, and the cause has not been traced.

The reset check is not exact. The flop list takes every flop that Yosys
mapped to a synchronous reset cell, and Yosys also maps a plain synchronous
clear that way. The 20 unknown flops printed are all bits of `older_reg` in
the read age matrix (kmc_cmdq_age), which has no reset in the RTL and is
cleared column by column on insert. Whether the rest of the 1,192 are of
the same kind has not been checked. Of the flops counted without a reset,
31 lost the instance name that marks a reset during synthesis. The RAM
macro models are not counted as flops.

## Known issues

Failing tests stay in the suite. A test named at the start of a line below
does not fail `make test`, and its line gives the reason.

- `top_switch_ref_postponed` has not passed. The PHY holds back the
  acknowledge of a periodic training step on channel 0, so only urgent
  refresh is served and debt of rank 0 reaches P (4) once per interval
  (tREFIpb cut to 480 ticks), while full-line writes to closed banks of the
  channel fill the write queue above wm_high (12). The switch start is
  timed from the refresh clock of the design to complete while debt is at
  P, in both directions, every written line is read back, and the refresh
  commands of each rank must match the intervals spent outside
  self-refresh within 2. Its one run went to the cycle watchdog
  (1,000,000 cycles, 567 s) after the boot without printing the start of
  any phase, with 269,085 reads answered, so the wait that holds it has not
  been found. A passing run should need well under 200,000 cycles, so its
  watchdog is now 300,000 cycles to keep it from holding CI.
- `make coverage` has not run to its end, so there is no top-level line,
  branch, toggle or cover-point figure, and it is not a stage of
  `make ci`. The instrumented tb_full builds in 53 minutes at `-O1` on a
  loaded machine, but one compiler process of the instrumented tb_single
  reached 10.0 GB and was stopped, and five RAM modules have no coverage
  data in the full build.
- `.ci/run` takes more than 114 minutes on two cores, over the 60-minute
  target, and 34 min 44 s on eight cores, over the target of about 15
  minutes (see Build and test). The full testbench compile (25 to 45
  minutes on two cores) and the top-level simulations (2,724 s of one
  core) are most of it, and `make coverage` is not yet a stage.
- The single build misses timing at floorplan by 243.3 ps at WC (setup, in
  the kmc_sched pick) and by 2.3 ps at BC (hold, before clock tree
  synthesis), from `make synth UNIT=kmc_single`. `make synth` of kmc_full
  gets through synthesis (1,181,790 cells) but its floorplan timing has
  not been read.
- kmc_cmdq closes at its own boundary with +0.6 ps at WC
  (`make synth UNIT=kmc_cmdq`), measured at floorplan with no routed wires,
  so the layout may take that margin.
- kmc_sched misses by about 625 ps at its own boundary at WC. The pick
  pipelines that reached -0.1 ps and -118.2 ps in trials are not in this
  design, because their top-level utilization and latency have not been
  measured.
- kmc_ram_1p and the fakeram7_64x256 and fakeram7_256x256 models are in
  the file lists, but no unit instantiates them. The check-byte cache of
  kmc_ecc, which could use the one-port wrapper, still holds its 16,384
  bits in flops. For the same reason the report of `make coverage` fails
  on them, and on the fakeregfile_64x64 and fakeregfile_128x64 models that
  the full build does not use.
- kmc_ecc misses by 241.5 ps at its own boundary at WC, with 541 failing
  endpoints when the floorplan repair was stopped (`make synth
  UNIT=kmc_ecc`). The worst endpoint is `ecc_fill_now`, and the unit is
  136,463 cells because its check-byte cache RAM is built from flops. No
  fix has been tried yet.
- The reorder buffer release path closes at its boundary with +23.6 ps at
  WC, measured at floorplan with no routed wires.
- Only kmc_arb, kmc_ref and kmc_init have been laid out. The layout of
  kmc_init missed setup at WC by 10.0 ps on its `store_rd_data` outputs
  (`make pnr UNIT=kmc_init`). The RTL has since registered that output and
  closes at floorplan with +612.8 ps, but its new layout stopped during
  global routing and has not been run again.
  No other unit has been through `make pnr`.
- `make gls` fails on the netlist of kmc_single. `phy0_cmd_valid` is
  unknown on gates from cycle 20 of top_gls_single, and 1,192 flops that
  the flop list counts as reset are unknown after reset (see Gate-level
  simulation). The cause has not been traced.
- kmc_sched (777 lines) is not split into submodules, because its split
  came with the pick pipeline that is not in this design. kmc_cmdq.v is
  970 lines, of which about 500 are logic and the rest ports, declarations
  and instance connections. The occupancy counts and credits moved to
  kmc_cmdq_count, but the instance connections took as many lines as the
  logic that left.
- `pin_wr_valid` of kmc_cmdq has a combinational path from its
  `col_pick_index` input to the output, because a write that lost its
  merge must pin its check bytes in the cycle after the race. With both
  30% port budgets it had +197.3 ps at WC before the write CAM change.
- The command queue restructure is shown equal to the previous RTL by the
  unit tests (identical `cmdq_full` logs on the same seed) and, by Yosys equivalence, only for the 16-entry age matrix. The
  data path, channel and top-level splits were proved equal by Yosys
  equivalence with their child units as black boxes.
- Mutant rows 62 to 64, over the wiring submodules of the channel and the
  top level, are in the table but their units are not in
  `dv/mutants/active.txt`, so `make mutants` does not run them. Their
  smallest tests are top-level tests, and a whole testbench build with one
  compile job did not finish within the 900 s limit of a mutant run.
- The ECC rules are stricter than the ordering models in two places:
  partial-word writes never merge and an entry with a read-modify-write is
  never forwarded from, and new check bytes wait for every read issued
  before their write, not only reads of the same line.
- The top_sr6 bound of 16 partial-write reads between two scrub reads is
  set in the testbench, not derived from the rule of the specification.
- The reset tests present their AXI access in the first cycle in which AXI
  allows one after initialization, and check that no AXI ready rises more
  than 2 cycles before the init_done interrupt.
- The immediate-assertion forms of the checkers in `dv/checkers`,
  including those of kmc_pwr and kmc_ecc, have not been run in SymbiYosys.
  Only the property modules of `dv/formal` have.
- The formal proofs leave out refresh, MRW and MRR commands on kmc_bank and
  kmc_sched, and the column relations (tCCD, tWTR, tRTW, and tRTP and tWR
  on PRE). The reachability bound is proved only for kmc_pwr_channel's own
  share. Refresh debt, the scheduler's grant waits and the rest of the
  bound of the specification are checked in simulation only.
- With two banks and tFAW up to 20 ticks, five ACTs cannot come close
  enough for the four-activate window to bind, so a tFAW flag one tick
  loose is not caught by the kmc_bank proof.
- In kmc_bank, a swap with a bank open is legal at the unit interface and
  is prevented by the switch sequencer alone, so the closed-bank rule of
  the swap is proved only under the assumption that the rank is in
  self-refresh.
- The refresh rule of the specification carries a 16-tick margin that
  matches the slack of the refresh checker and has not been proved.
- Postponed-refresh events are lost when both ranks of a channel produce
  more than one in a cycle, seen only with 16-tick intervals at 4x in the
  refresh unit testbench.
