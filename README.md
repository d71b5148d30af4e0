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
failure does not hide another, and fails if any stage fails. `JOBS` (all
cores by default) sets how many builds, tests and mutants run side by side.
Each Verilator build compiles with two jobs.

| stage | make target | what runs |
|---|---|---|
| static | `lint`, `elab` | Verilator `-Wall` and slang on both builds, and Yosys with slang (no latch, loop, undriven or multiply driven net) |
| test | `test` | every unit and top-level test, directed and random on fixed seeds |
| formal | `formal` | the SymbiYosys proofs of `dv/formal` (below) |
| mutants | `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree |

`make coverage` builds its own instrumented testbenches in `build/cover`,
runs every test on them and reports line, branch and toggle coverage per
module with `dv/coverage.py`, and the hit count of every functional cover
point. It is not a stage of `make ci` yet (see Known issues). `make model`
runs the Murphi ordering models outside continuous integration (Debian
package rumur).

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and boolector, Python 3, g++ and GNU make.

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

### Coverage

`make coverage` merges the counts of each build with `verilator_coverage`
and writes `build/cover/coverage/full.txt` and `single.txt`, with the
uncovered lines in `<build>_missed.txt`. The checkers and testbench are not
counted (`dv/cover/kmc_cover.vlt`). The target is 90% of the lines and 90%
of the branches of every module in each build. A line, branch or cover
point is excluded only by a row of `dv/cover/exclusions.tsv` with its
reason. The functional cover points are SVA `cover property` statements in
one module per unit under `dv/cover/`, bound to that unit's ports and
registers:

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
| sequential 64-byte reads, per-bank refresh | 90% | 97.9% | top_perf_seq |
| sequential 64-byte reads, all-bank refresh | 90% | 96.6% | top_perf_seq_ab |
| sequential 64-byte reads, ECC (useful share 87.4%) | 90% | 90.6% | top_perf_seq_ecc |
| random reads over all banks of both ranks, per-bank refresh | 65% | 86.1% | top_perf_random |
| random reads, all-bank refresh | 65% | 79.2% | top_perf_random_ab |
| random reads, ECC (useful share 50.0%) | 65% | 66.0% | top_perf_random_ecc |
| random 2:1 read/write mix, per-bank refresh | 55% | 73.2% | top_perf_mix |
| random 2:1 read/write mix, all-bank refresh | 55% | 67.6% | top_perf_mix_ab |
| random 2:1 read/write mix, ECC (useful share 50.0%) | 55% | 26.7% (missed) | top_perf_mix_ecc |
| frequency switch cost beyond PHY lock and tXSR | at most 600 cycles | 123 | top_switch_cost |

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

The figures below were taken on a machine shared with other jobs, at a
load average between 25 and 40 on 8 cores, so wall times are three to seven
times the CPU times. ABC time is the CPU time of the ABC process where it
was measured, and wall time otherwise. Slack is at the unit's own boundary
after the floorplan repair step.

| unit (`make synth UNIT=...`) | cells | area (um2) | macros | ABC | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| kmc_arb | 6,309 | 805 | 0 | 18 s in Yosys | +7.2 ps | +89.2 ps | +368.2 ps | +49.1 ps |
| kmc_ref | 12,774 | 1,431 | 0 | 405 s wall | -1926.2 ps | +69.6 ps | -40.1 ps | +46.5 ps |
| kmc_axi_port_rob | 15,531 | 3,046 | 12 | 17 s | +23.6 ps | +37.0 ps | +913.9 ps | +37.0 ps |
| kmc_bank | 27,075 | 3,704 | 0 | 79 s | +519.2 ps | +80.4 ps | +882.2 ps | +55.2 ps |
| kmc_cmdq | not reached | | | over 434 s | not reached | not reached | not reached | not reached |

The kmc_cmdq run was stopped at a 40-minute limit while ABC was still
mapping its 78,480 gates. kmc_bank was taken before it was split into
submodules. kmc_ref misses on
the largest age of a rank, which is built as a chain of 16
compare-and-select stages. kmc_dp, kmc_ecc, kmc_pwr, kmc_init, kmc_csr and
kmc_axi_port have not been run alone with the current SDC.

The reorder buffer releases beats from registers. A return sets its
present bit and the registered slot ready vector, the queue round robin
reads only registers, and stage 1 drives R directly while the R queue is
empty, so a return still reaches RVALID three edges later (checked by
`axi_port_full` and `axi_port_single`). The top-level latency tests have
not been rerun on this change. The worst paths of the unit now run from
the queue counts through the round robin into stage 1, the queue heads and
the queue counts, between +23.6 and +40 ps at WC.

`make synth UNIT=kmc_single SYNTH_CORES=2` was started on the design before
the reorder buffer change and had not finished when these notes were
written. Reading the design took 17 s and Yosys took 26 minutes before ABC.
ABC maps one module at a time, and the larger modules took:

| module | ABC input | ABC CPU | ABC wall |
|---|---|---|---|
| kmc_axi_port_wbuf | | 38 s | 221 s |
| kmc_bank | | 106 s | 437 s |
| kmc_cmdq | 75,422 gates | 444 s | 1,705 s |
| kmc_cmdq_age, 64 entries | 17,048 gates | 215 s | 1,475 s |
| kmc_cmdq_age, 32 entries | | 13 s | 49 s |

Every other module mapped so far (kmc_arb, kmc_axi_port and its split,
FIFO, reorder buffer and map instances, kmc_csr, kmc_dp, kmc_init and
kmc_pwr_channel) took between 5 and 115 s of wall time, and kmc_ref took
928 s. The run was mapping kmc_sched when these notes were written.

About 60,000 ASAP7 cells take 18 GB of this machine's 24 GB to route. The
full build is far above that, because it holds four reorder buffers of
15,500 cells, two kmc_bank of 27,000 cells, two command queues of about
78,000 gates before mapping and two schedulers, so it can only be laid out
unit by unit.

Mutants (`make mutants`): 30 deliberate test bugs, drawn with
`dv/mutants/draw.sh` over every unit and kept in `dv/mutants/mutants.tsv`.
Rows 12 and 16 left the table because their lines are gone, and kmc_pwr
and kmc_ecc drew four rows each. Each row is applied to a copy of the RTL
and run against its test. Survivors of rows 6, 10, 14, 15 and 20 are proved equivalent by SymbiYosys
miters at full size (`make equiv`, rerun by `make mutants`). Two rows are
waived. Row 13 is equivalent by analysis (the reserved-entry index is read
only while a reserved entry is free), but its miter no longer finishes in
8 minutes since the command queue gained the ECC insert paths. Row 29
changes only the choice of cache entry, which the specification leaves
open, because the cache still fills each line whose check bytes are not
valid.

## Known issues

Failing tests stay in the suite. A test named at the start of a line below
does not fail `make test`, and its line gives the reason.

- `top_perf_mix_ecc` misses its target: 26.7% against 55% for the random
  2:1 mix with ECC. Every random line misses the check-byte cache, and each
  channel has one check-byte write-back in flight at a time.
- `top_urgent_ranks` fails. With per-bank refresh at the 4x MR4 rate and
  row hits on every bank, rank 1 met its deadline on a tie with rank 0 (worst
  gap 0.63 of the deadline), but the refresh counts fell behind the
  interval count by up to 32 commands (seed 134, cycle 41648), past the debt
  saturation of 31. The all-bank part stops earlier on a testbench
  question: the Petri net ages banks from DRAM reset, while refresh starts
  when initialization ends. Urgent refresh still serves rank 0 first on a
  tie.
- `top_switch_ref_postponed` fails because the test does not bring refresh
  debt up to the postponement limit before it requests the switch (refresh
  fits between the ACTs of its traffic). The switch itself and the
  nanosecond deadline check pass in that run.
- The whole design is not timed. `make synth` has not finished on this
  machine in two runs (see Synthesis), so kmc_cmdq, kmc_dp, kmc_ecc, kmc_pwr, kmc_ref,
  kmc_init and kmc_csr have no figures in context, and `make pnr` does not
  exist.
- kmc_sched misses at its own boundary (see Synthesis). The worst paths run
  from the queue inputs through the per-entry candidate, the age pick and
  the row pick priority into the pick registers and cap_turn_reg.
- The read release path of the reorder buffer misses at the unit boundary
  (see Synthesis). It runs from the channel returns through the slot ready
  vector, the queue round robin and the descriptor mux into the queue head,
  count and RAM read enable. In the design the returns leave registers in
  kmc_dp, so the 30% input budget overstates it, but it is not closed.
- kmc_cmdq (about 1,060 lines), kmc_dp (about 790) and kmc_csr (about 720)
  are past the size at which a module should be split.
- A scrub of a clean line, and a dropped scrub write-back, still issue a WR
  with every byte masked, because kmc_cmdq cannot retire an unissued entry.
  A scrub read waits until no read-modify-write is queued, so heavy
  partial-write traffic can hold the scrubber back without bound.
- The ECC rules are stricter than the ordering models in two places:
  partial-word writes never merge and an entry with a read-modify-write is
  never forwarded from, and new check bytes wait for every read issued
  before their write, not only reads of the same line.
- top_dr10 passes without showing a scrub race on its own (its race count
  includes read-modify-write and AXI reads). top_sr1 shows the race.
- The reachability bound of power-down and self-refresh checked by the
  protocol checker is derived in the testbench. The specification states
  no bound.
- The ECC paths of kmc_cmdq are covered at the top level only, because the
  cmdq unit testbench runs with ECC off.
- The coverage and formal targets are not in continuous integration yet.
  The immediate-assertion forms of the checkers, including those of
  kmc_pwr and kmc_ecc, have not been run in SymbiYosys.
- Refresh debt saturates at +31. Intervals owed beyond that, possible only
  with timing sets that break the refresh rule of the specification, are
  not counted.
