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
in `doc/design_review.rst`, the verification trace and the account of each
sign-off run in `doc/verification.rst`, and the register header for
software is `sw/kmc_regs.h`.

## Features

- AXI4 ports with INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, exclusive accesses served as normal, per-line decode errors,
  per-ID ordering of R and B, an 8-line W buffer and a 32-line read reorder
  buffer with one RAM half per channel.
- Programmable address map with XOR hashing of channel, bank group and bank,
  capacity check and ECC holes.
- QoS arbitration with classes, urgency, aging and token-bucket regulators,
  reprogrammable live through shadow and commit.
- Per channel, a 64-entry read CAM and a 32-entry write CAM with forwarding,
  merging, write-after-read and write-after-write order, and entries
  reserved for inline ECC.
- First-ready oldest-first scheduling with age caps, urgency, watermark
  direction changes and idle close, one row and one column command per
  cycle, and bank timing for every relation of the specification in ticks,
  with two timing sets and a swap that waits for every counter and for every
  bank to be closed.
- All-bank, per-bank and per-2-bank refresh with postponement, pull-in,
  per-target ages and MR4 rate changes, carried across a frequency switch.
- Idle power-down and self-refresh per rank, software self-refresh, periodic
  training, and the frequency-switch sequencer that moves both channels
  between the two timing sets under live traffic.
- Inline SEC-DED (72,64) ECC in the full build: check bytes in one eighth of
  each row, a 32-line check-byte cache per channel in register-file macros
  with per-byte valid and dirty bits, read-modify-write of partial words
  with poison, per-beat SLVERR, error log and counters, and a scrubber.
- Microcode initialization with MRW tables and training steps, and the APB
  register file with shadow and commit, event and error counters and W1C
  interrupts.

## Build and test

The test command, run by continuous integration through `.ci/run`:

```
make ci
```

| target | what runs | in `make ci` |
|---|---|---|
| `lint`, `elab` | Verilator `-Wall` and slang on both builds, every RTL file as Verible formats it, Yosys with slang (no latch, loop, undriven or multiply driven net) | yes |
| `test` | every unit test and the top-level tests, directed and random on fixed seeds | yes |
| `formal` | the SymbiYosys proofs of `dv/formal` | yes |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the tree | yes |
| `perf` | the long top-level tests (the `_ab` and `_ecc` utilization variants and seven long corner tests) | no |
| `coverage` | every test on instrumented testbenches, line, branch and toggle per module | no |
| `model` | the Murphi ordering models (Debian package rumur) | no |
| `synth`, `pnr`, `gls` | ASAP7 synthesis to floorplan timing, layout of one unit, gate-level replay | no |

`make ci` runs its stages one after the other, each to its end, prints
the wall and CPU time of each, and fails if any stage fails. `JOBS` (all
cores by default) sets how many builds, tests and mutants run side by side.
The long top-level tests run in `make perf`, and each requirement they
check keeps a test in `make test`:

| test in `make perf` | what it checks | test in `make test` |
|---|---|---|
| top_perf_seq_ab, top_perf_random_ab, top_perf_mix_ab | utilization targets with all-bank refresh | top_perf_seq, top_perf_random, top_perf_mix, top_refresh_ab |
| top_perf_seq_ecc, top_perf_random_ecc, top_perf_mix_ecc | utilization targets with ECC | top_perf_seq, top_perf_random, top_perf_mix, top_latency_ecc |
| top_sr5 | every line with a correctable error rewritten by a scrub pass | unit_ecc_scrub, top_dr10, top_sr1 |
| top_sr6 | the scrub wait bound under sparse partial writes | top_dr10, top_sr1, top_ecc_rmw_double |
| top_dr9 | DR-9, drain with ECC and full queues | unit_ecc_cache |
| top_ecc_errors | DR-12, error counters and log | top_ecc_rmw_double, unit_ecc_code |
| top_urgent_ranks | urgent refresh on both ranks, CNT_REF_POSTPONED count | unit_ref, top_dr5, top_dr8, top_sr3 |
| top_refresh_pb, top_refresh_p2b | per-bank and per-2-bank refresh counts and rotation | unit_ref, top_dr7_pb, top_dr7_p2b |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and boolector, Python 3, g++, GNU make and ccache (which
`.ci/run` installs from Debian when it is missing). The flow targets use
OpenROAD-flow-scripts with the ASAP7 platform, and `make gls` uses Icarus.

## Results

### Performance

Full build unless the test name ends in `_single`, refresh on, utilization
over 100,000-cycle windows. Each test fails if its target is missed. With
ECC, check-byte transfers count as bus time.

| figure | target | measured | test |
|---|---|---|---|
| idle AR accept to ACT on the PHY | at most 6 cycles | 6 | top_latency, top_latency_single, top_latency_ecc |
| PHY read data to R beat, no ECC | at most 4 cycles | 4 | top_latency, top_latency_single |
| PHY read data to R beat, ECC | at most 6 cycles | 6 | top_latency_ecc |
| sequential 64-byte reads | 90% | 96.7% | top_perf_seq |
| sequential 64-byte reads, all-bank refresh | 90% | 96.2% | top_perf_seq_ab (`make perf`) |
| sequential 64-byte reads, ECC | 90% | 91.9% | top_perf_seq_ecc (`make perf`) |
| random reads over all banks of both ranks | 65% | 86.1% | top_perf_random |
| random reads, all-bank refresh | 65% | 79.6% | top_perf_random_ab (`make perf`) |
| random reads, ECC | 65% | 66.1% | top_perf_random_ecc (`make perf`) |
| random 2:1 read/write mix | 55% | 73.1% | top_perf_mix |
| random 2:1 read/write mix, all-bank refresh | 55% | 67.3% | top_perf_mix_ab (`make perf`) |
| random 2:1 read/write mix, ECC | 55% | 57.0% | top_perf_mix_ecc (`make perf`) |
| frequency switch cost beyond PHY lock and tXSR | at most 600 cycles | 120 | top_switch_cost |
| AR accept to ACT with the rank in power-down | none stated | 10 | top_latency_pd |

Figures without a target beside them come from `make test`. Every figure
above was measured on the present tree.

### Formal proofs

`make formal` proves the arcs of the timed Petri net (DRAMPyML: A Formal
Description of DRAM Protocols with Timed Petri Nets, sections on the Petri
net model and its analyses) at reduced size, with a cover task that must
reach the precondition of every property.

| unit | size | engine | properties |
|---|---|---|---|
| kmc_bank | rank 0, banks 0 and 1, timings up to 12 ticks, tFAW up to 24, tRFC up to 16 | k-induction, depth 16 | no ACT to an open bank, tRCD, tRAS, tRP, tRC, tRRD, at most four ACTs in tFAW (binding: five ACTs fit in the window), REFab only with the rank closed, REFpb and REFp2b only to closed banks, tRFCab and tRFCpb before the next ACT, ACT alone in its cycle, no PDE or SRE with a bank open, a swap only with every interval run out and every bank closed |
| kmc_sched with kmc_bank | two read and two write entries, rank 0, banks 0 and 1, refresh, MR4 poll and maintenance requests as free inputs | k-induction, depth 16 | every pick under its ready flag and outside the masks, no traffic pick while the switch hold is up, and every kmc_bank property on the PHY slots of the loop |
| kmc_ref | full size, refresh intervals up to 16 ticks | k-induction, depth 8 | urgent only with a request, positive debt always requested, urgent at the postponement or age limit, no request in self-refresh, rotation one target per grant |
| kmc_pwr_channel | both ranks, short idle times | PDR | an idle PDE or SRE only right behind the PREA of its rank, power-down and self-refresh reached within the idle time plus 11 cycles of quiet |

Each proof states its depth, and a failed, undecided or timed-out task
fails the target. Measured in the last `make ci`, four proofs side by side on eight cores: kmc_ref
19 s, kmc_pwr_channel 155 s, kmc_bank 174 s, kmc_sched 223 s. Harnesses,
assumptions and what the proofs leave out are in `doc/verification.rst`.

### Mutants

`make mutants` applies each deliberate test bug of
`dv/mutants/mutants.tsv` (drawn with `dv/mutants/draw.sh` over every unit)
to a copy of the tree and runs its smallest killing test, which may be a
proof (`formal-kmc_bank` for row 66, the activate window one tick loose).
The table has 45 rows, 28 in control and 17 in data logic. In the last
`make ci` all 45 gave 36 killed, 7 survivors proved equivalent by
SymbiYosys miters (`make equiv`, rerun by `make mutants`) and 2 waived with
their reasons in the table. Rows 62 to 64 (channel and top-level wiring)
are killed by top_bursts_single, each on a single-build testbench of its
own, in 541 to 634 s of the 900 s limit.

### Synthesis

`make synth UNIT=<module>` takes one module through the OpenROAD flow on
ASAP7 to floorplan timing at 1739 ps with the WC and BC corners, from
`syn/config.mk` and `syn/constraint.sdc` (30% of the cycle as maximum and
5% as minimum delay on every port, reset not timed before placement).
`make synth UNIT=kmc_single` runs the whole single build, `make synth` the
whole full build.

| unit (`make synth UNIT=...`) | cells | area (um2) | macros | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|
| kmc_pwr | 2,055 | 255 | 0 | +576.4 ps | +89.2 ps | +636.1 ps | +48.8 ps |
| kmc_arb | 6,309 | 805 | 0 | +7.2 ps | +89.2 ps | +368.2 ps | +49.1 ps |
| kmc_ref (before the per-rank postponed events) | 11,930 | 1,345 | 0 | +69.9 ps | +69.6 ps | +672.4 ps | +46.4 ps |
| kmc_init | 20,961 | 2,894 | 0 | +612.8 ps | +98.2 ps | +926.8 ps | +50.9 ps |
| kmc_axi_port_rob | 15,531 | 3,046 | 12 | +23.6 ps | +37.0 ps | +913.9 ps | +37.0 ps |
| kmc_csr | 19,793 | 2,585 | 0 | +531.4 ps | +88.2 ps | +964.7 ps | +48.2 ps |
| kmc_bank (before its split and the closed-bank swap) | 27,075 | 3,704 | 0 | +519.2 ps | +80.4 ps | +882.2 ps | +55.2 ps |
| kmc_cmdq | 98,997 | 14,822 | 0 | +0.6 ps | +69.6 ps | +410.4 ps | +46.8 ps |
| kmc_ecc | 57,445 | 8,614 | 4 | +123.7 ps | +69.6 ps | +450.3 ps | +49.5 ps |
| kmc_sched | not rerun | | | about -625 ps | | | |

kmc_ecc holds each channel's check-byte cache in four fakeregfile_64x64
macros with bit write masks (136,463 cells when it was built from flops).

`make synth UNIT=kmc_single`, the whole single build (334,601 cells,
46,359 um2, 16 macros), measured before the check-byte cache and the
postponed-event changes:

| corner | worst setup | worst hold (before clock tree synthesis) |
|---|---|---|
| WC | -243.3 ps | +47.3 ps |
| BC | +775.7 ps | -2.3 ps |

The worst setup paths end in kmc_sched (`cap_turn_reg`, `row_cmd_bank`,
`ref_grant`). `make synth` of the full build got through Yosys and ABC
(1,181,790 cells, 163,392 um2) but its floorplan timing has not been
read.

### Layout

`make pnr UNIT=<module>` continues one module through placement, clock
tree, routing and the final reports, from the same config and SDC. Neither
build fits this machine's memory as one layout, so the design is laid out
unit by unit. Slack is on the final database with extracted parasitics.

| unit (`make pnr UNIT=...`) | cells | area (um2) | utilization | WC setup (worst / total) | WC hold | BC setup | BC hold | DRC | wall time |
|---|---|---|---|---|---|---|---|---|---|
| kmc_pwr | 2,223 | 277 | 55% | +484.5 / 0 ps | +13.8 / 0 ps | +604.5 / 0 ps | +50.3 / 0 ps | 0 | 26 min |
| kmc_axi_port_split | 1,271 | 168 | 55% | +90.4 / 0 ps | +19.4 / 0 ps | +627.7 / 0 ps | +50.5 / 0 ps | 0 | 37 min |
| kmc_arb | 8,232 | 968 | 60% | +21.3 / 0 ps | +10.9 / 0 ps | +384.7 / 0 ps | +43.2 / 0 ps | 0 | 39 min |
| kmc_ref (before the per-rank postponed events) | 11,348 | 1,341 | 50% | +117.4 / 0 ps | +23.2 / 0 ps | +724.1 / 0 ps | +44.4 / 0 ps | 0 | 101 min |
| kmc_init (before its store read was registered) | 20,204 | 2,970 | 51% | -10.0 / -14.5 ps | +29.5 / 0 ps | +340.6 / 0 ps | +38.1 / 0 ps | 0 | 80 min |

Cells include the buffers and clock tree that the flow adds and leave out
fill and tap cells. Wall time is summed over the flow logs, on a machine
shared with other builds. kmc_bank did not finish in two attempts (see
Known issues). kmc_csr, kmc_dp_read, kmc_dp_write, kmc_axi_port_rob,
kmc_axi_port_wbuf, kmc_ecc, kmc_sched and kmc_cmdq have not been laid out.

### Gate-level simulation

`make gls` records every port of kmc_single in a Verilator run of
top_gls_single, then replays the inputs on the synthesized netlist in
Icarus with the ASAP7 cell models, once from unknown flops and three times
with the flops that have no reset started at random values, and compares
the outputs in every cycle. Every one of the 15,674 flops with a reset is
known when reset is released. The replay still fails:
`phy0_cmd_valid` is unknown from cycle 12 in every run, entering through
the scheduler's `row_cmd_valid`, and the seeded runs do not build (see
Known issues). The classes of the flops found unknown and their fixes are
in `doc/verification.rst`.

### Coverage

`make coverage` builds instrumented testbenches of both builds in
`build/cover` (C++ at `-O0`, 665 s and 462 s to build, at most 1.4 GB a
process), runs every test of `make test` and `make perf` on them, and
reports line, branch and toggle coverage per module and build with
`dv/coverage.py`, with the cover points of `dv/cover`. It has not run to
its end, because at `-O0` the tests run about ten times slower than at
`-Og`. From the 64 tests that had run, every module was at or above 90% of
lines and branches except kmc_channel_queues in the full build (one of two
branches, the scrub write-back merge, reached only by the scrub tests that
had not yet run), with 99.4% of lines and branches and 94.7% of toggles in
the full build and 99.5%, 99.6% and 87.9% in the single build. 20 cover
points of the full build and 6 of the single build were not yet hit.

### CI time

A clean-clone `.ci/run` of this tree on eight cores (`JOBS=8`), with two
layouts running beside it, took 44 min 40 s: static 261 s, test 1,340 s,
formal 223 s and mutants 856 s, with 9,736 s of CPU time in all. The
simulation models compile at `-Og`. On two cores the run has not been
measured to its end (see Known issues).

## Known issues

Every test of `make test` and `make perf` passes on the present tree except
those named at the start of a line below.

- `make gls` fails on the netlist of kmc_single. `phy0_cmd_valid` is
  unknown on gates from cycle 12 in every replay, entering through the
  scheduler's `row_cmd_valid` at the first edge after reset, and not traced
  further. `fwd_done_slot` of kmc_dp_read has no reset and, on gates, is no
  longer masked by its valid bit in the kmc_cmdq occupancy count.
- The seeded gate-level replays do not build, because the patched flop
  primitive of `syn/gls/kmc_gls_cells.py` shares its name and include guard
  with the stock ASAP7 one, and their random start values would not survive
  reset as written.
- 21 flops of the kmc_single netlist, named only by number, match no RTL
  register and are not checked for reset by `make gls`.
- kmc_sched misses setup by about 625 ps at its own boundary at WC, and the
  single build by 243.3 ps in the scheduler pick (`make synth
  UNIT=kmc_sched`, `make synth UNIT=kmc_single`). A pick pipeline split
  into submodules, with the bank flags looked up a cycle ahead, reached
  -293.4 ps at WC (70,774 cells) and held every latency and utilization
  target but one after two attempts. It is not in this design, because
  random reads with ECC fell to 64.4% against 65%. kmc_sched.v stays
  unsplit at about 780 lines.
- `make synth` of the full build has no floorplan timing, and the single
  build has not been timed again since the check-byte cache moved into
  register files.
- kmc_cmdq closes at its own boundary with only +0.6 ps at WC, measured at
  floorplan, and `pin_wr_valid` still runs from the `col_pick_index` input
  to the output. A registered pin failed `a_pin_kept` with the early
  check-byte lookup (top_ecc_random, seed 161).
- Timing hazards found by reading and not yet measured: the early tag
  compare and the free count of kmc_ecc, the token update of kmc_arb, the
  release path of the read reorder buffer, the address map feeding the
  port's take and pops in one cycle, the `wake` hint from the AXI valids
  to kmc_pwr_channel, and R data from the RAM to the port outputs.
- Some field positions are literals (kmc_pwr, kmc_csr_apb, kmc_dp_ecc,
  kmc_ecc, kmc_ecc_scrub), and some payload registers have no reset
  (pointers of the read reorder buffer and W line buffer, split state, the
  tags of kmc_ecc) because valid bits that are reset mask them.
- Only kmc_pwr, kmc_axi_port_split, kmc_arb, kmc_ref (before its
  postponed-event change) and kmc_init have been laid out. kmc_bank failed
  twice: global routing overflowed next to its 2,513 pins at 50%
  utilization, and at 30% clock tree synthesis hit the flow's buffer limit.
  The second kmc_init layout was stopped in detailed routing, so its best
  is the first layout's -10.0 ps at WC.
- An overlapped switch misses its 600-cycle cost when a COMMIT lowers the
  postponement limit below the refresh debt during the switch: 840 cycles
  in top_live_changes at seed 271, spent on 15 urgent per-bank refreshes
  before SRE, which the switch sequence of the specification requires.
- With both age caps at 0, the first round of top_live_cap_zero takes
  20,074 cycles to drain, and reads can wait as long as ready writes keep
  coming. No bound is specified for that setting.
- A decode error is counted in CNT_DECERR in the third cycle after its line
  fails, which meets the two-cycle rule of the counters only when counted
  from the R or B response.
- `a_store_before_routine` of the microcode checker has not been shown to
  fire, because no test raises a routine start in the cycle a store write
  lands.
- sched_unit at seed 4 (not a seed of the suite) fails: a capped write
  waits more than 3,000 cycles in the MR4 write-stream phase.
- `.ci/run` misses its 60-minute target on two cores. Its test stage
  alone took 5,070 s of wall time on two cores of the shared machine, and
  the whole run needs about 7,900 s of CPU time. On eight cores it took
  44 min 40 s against the target of about 15 minutes.
- Mutant rows 62 to 64 build a whole single-build testbench each, about
  320 s of CPU, and on a loaded machine exceed the 900 s limit of a mutant
  run, which counts them as not killed.
- `make coverage` has not run to its end, so there is no final line,
  branch, toggle or cover-point figure. On the single build nothing yet
  reaches the training time-out, a full or closed read queue, or timing set
  1 with all-bank and per-2-bank refresh.
- Hierarchical Verilation cannot shrink the testbench with Verilator 5.052:
  parameterized blocks are inlined again, binds are applied twice, and the
  testbench reads kmc_ref debt and the write count by hierarchical name.
- The early check-byte lookup was reviewed with no fault beyond ER-1, but
  the margin of the internal request queue was not recomputed, because no
  document gives its depth.
- The vector rewrite of the W line buffer (kmc_axi_port_wbuf) is shown
  equal only by identical unit-test logs on their seeds. A Yosys
  equivalence run left 1,846 cells unproven.
- top_sr1 reaches the race of SR-1 only one to four times a run since the
  column direction gives way to a queue with ready entries, and not at all
  at seeds 195 to 197, so it now runs at seed 204. Its stimulus does not aim
  at the race.
- top_sr6 checks the scrub bound at two scrub intervals, and the 48-cycle
  interval does not hold the scrubber back under its load, so the interval
  term of the bound is not exercised. The bound is not proved.
- The ECC rules are stricter than the ordering models in two places:
  partial-word writes never merge and an entry with a read-modify-write is
  never forwarded from, and new check bytes wait for every read issued
  before their write, not only reads of the same line.
- The immediate-assertion forms of the checkers in `dv/checkers`,
  including those of kmc_pwr and kmc_ecc, have not been run in
  SymbiYosys. Only the property modules of `dv/formal` have.
- The formal proofs leave out the column relations, the mode-register
  relations, tpbR2act, tpbR2pbR, tXP and tXSR, which simulation checks.
  The reachability bound is proved only for kmc_pwr_channel's own share.
- The refresh rule of the specification carries a 16-tick margin that
  matches the slack of the refresh checker and has not been proved.
