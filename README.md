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
  timing sets and a swap that waits for every counter to run out and every
  bank to be closed.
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
| `perf` | the long top-level tests (the `_ab` and `_ecc` utilization variants and seven long corner tests) | no |
| `coverage` | every test of `make test` and `make perf` again, with toggle counts as well | no |
| `model` | the Murphi ordering models (Debian package rumur) | no |
| `synth`, `pnr`, `gls` | ASAP7 synthesis to floorplan timing, layout of one unit, gate-level replay | no |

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
| sequential 64-byte reads | 90% | 96.1% | `top_perf_seq` |
| sequential 64-byte reads, all-bank refresh | 90% | 96.9% | `top_perf_seq_ab` |
| sequential 64-byte reads, ECC | 90% | 91.1% | `top_perf_seq_ecc` |
| random reads over all banks of both ranks | 65% | 86.1% | `top_perf_random` |
| random reads, all-bank refresh | 65% | 79.6% | `top_perf_random_ab` |
| random reads, ECC | 65% | 66.1% | `top_perf_random_ecc` |
| random 2:1 read/write mix | 55% | 73.0% | `top_perf_mix` |
| random 2:1 read/write mix, all-bank refresh | 55% | 67.8% | `top_perf_mix_ab` |
| random 2:1 read/write mix, ECC | 55% | 56.5% | `top_perf_mix_ecc` |
| frequency switch cost beyond PHY lock and tXSR | at most 600 cycles | 120 | `top_switch_cost` |
| switch cost at per-bank refresh debt +31 | at most 600 cycles | 252 | `top_switch_debt`, `top_switch_debt_single` |
| switch cost right after a granularity change, debt above P | at most 600 cycles | 263 (single build 262) | `top_set1_refresh`, `top_set1_refresh_single` |
| AR accept to ACT with the rank in power-down | none stated | 10 | `top_latency_pd` |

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
| `formal-kmc_bank` | rank 0, banks 0 and 4 (two bank groups), timings up to 12 ticks, tFAW up to 24, tRFC up to 16 | k-induction, depth 16 | no ACT to an open bank, tRCD, tRAS, tRP, tRC, tRRD, at most four ACTs in tFAW (binding: five ACTs fit in the window), REFab only with the rank closed, REFpb and REFp2b only to closed banks, tRPpb and tRPab before every refresh and tRRD before REFpb and REFp2b, PRE only to an open bank, tRFCab and tRFCpb before the next ACT, ACT alone in its cycle, no PDE or SRE with a bank open, a swap only with every interval run out and every bank closed | 61 s |
| `formal-kmc_bank_col` | the kmc_bank harness, column timings up to 12 ticks | k-induction, depth 12 | RD and WR only to an open bank, a rank in power-down or self-refresh takes only PDX or SRX, tCCD_L and tCCD_S, tWTR_L and tWTR_S, tRTW, tRTP and tWR before PRE, tpbR2act, tpbR2pbR, tMRW, tMRD, tMRR, tXP, tXSR, tRFCab before any command, tCKE, tSR, a swap only with these intervals run out | 36 s |
| `formal-kmc_bank_ranks` | bank 0 of both ranks | k-induction, depth 12 | tCCD_R and tRTW between ranks | 12 s |
| `formal-kmc_sched` (with kmc_bank) | two read and two write entries, rank 0, banks 0 and 1, refresh, MR4 poll and maintenance requests as free inputs | k-induction, depth 16 | every pick under its ready flag and outside the masks, no traffic pick while the switch hold is up, and every row property of kmc_bank on the PHY slots of the loop | 106 s |
| `formal-kmc_ref` | full size, refresh intervals up to 16 ticks | k-induction, depth 8 | urgent only with a request, positive debt always requested, urgent at the postponement or age limit, no request in self-refresh, rotation one target per grant, a paying rank asks for urgent REFab to bank 0 | 9 s |
| `formal-kmc_pwr_channel` | both ranks, short idle times | PDR | an idle PDE or SRE only right behind the PREA of its rank, REFab payment only after the rank's own PREA, power-down and self-refresh reached within the idle time plus 11 cycles of quiet | 34 s |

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
case `bank_rrd_unit` kills. The table has 58 rows, 39 in control and 19 in
data logic. Rows 62 to 64 (channel and top-level wiring) are killed by
top_bursts_single, each on a single-build testbench of its own, in 175 to
217 s of the 900 s limit.

| result in the last `make ci` | rows |
|---|---|
| killed | 49 |
| survived, proved equivalent by eqy (`make equiv`, rerun by `make mutants`) | 4 |
| survived, proved equivalent by a SymbiYosys miter (`make equiv`, rerun by `make mutants`) | 3 |
| waived, with the reason in the table | 2 |

### Synthesis

`make synth UNIT=<module>` takes one module through the OpenROAD flow on
ASAP7 to floorplan timing at 1739 ps with the WC and BC corners, from
`syn/config.mk` and `syn/constraint.sdc`. Reset is not timed before
placement. `make synth UNIT=kmc_single` runs the whole single build and
`make synth` the whole full build.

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
glue. Every port has a minimum delay of 5% of the cycle.

The flops of the neighbouring units sit on the same clock tree. We assume
that the tree of the whole build balances every sink, so the port delays
are taken against a virtual clock (`clk_ports`) whose source latency is the
unit's own insertion delay, and `clk` has the same ideal latency until
clock tree synthesis. `syn/config.mk` sets the figure from the middle of
the WC range of the unit's last layout (kmc_pwr 111 ps, kmc_arb 149 ps,
kmc_init 216 ps, kmc_bank 283 ps), and every other unit keeps 130 ps.
Worst slack is taken over the paths to flops and the paths to outputs.

With the port budgets, on the present tree unless marked:

| unit (`make synth UNIT=...`) | cells | area (um2) | macros | WC setup | WC hold | BC setup | BC hold | worst setup endpoint |
|---|---|---|---|---|---|---|---|---|
| kmc_arb | 6,309 | 805 | 0 | +157.6 ps | +89.2 ps | +213.6 ps | +49.1 ps | `grant_req` (from a flop) |
| kmc_ref (before the REFab payment) | 12,727 | 1,414 | 0 | +135.1 ps | +69.6 ps | +203.0 ps | +46.6 ps | `ref_type` (from a flop) |
| kmc_csr (before the named APB fields) | 19,559 | 2,562 | 0 | +42.1 ps | +88.2 ps | +111.1 ps | +48.4 ps | `store_index` (40% share) |
| kmc_init | 20,807 | 2,868 | 0 | +160.5 ps | +98.2 ps | +215.0 ps | +51.1 ps | `mrr_result` (from a flop) |
| kmc_bank | 26,993 | 3,591 | 0 | +23.1 ps | +85.6 ps | +204.7 ps | +57.3 ps | `act_ok_next` (65% share) |
| kmc_sched | 90,562 | 10,122 | 0 | -164.7 ps | +95.1 ps | +203.7 ps | +50.7 ps | `row_cmd_type` (pick register) |

With the old 30% port delays on every port, on earlier trees unless marked:

| unit (`make synth UNIT=...`) | cells | area (um2) | macros | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|
| kmc_pwr | 2,055 | 255 | 0 | +576.4 ps | +89.2 ps | +636.1 ps | +48.8 ps |
| kmc_arb | 6,309 | 805 | 0 | +7.2 ps | +89.2 ps | +368.2 ps | +49.1 ps |
| kmc_ref (before the per-rank postponed events) | 11,930 | 1,345 | 0 | +69.9 ps | +69.6 ps | +672.4 ps | +46.4 ps |
| kmc_init | 20,961 | 2,894 | 0 | +612.8 ps | +98.2 ps | +926.8 ps | +50.9 ps |
| kmc_axi_port_rob | 15,531 | 3,046 | 12 | +23.6 ps | +37.0 ps | +913.9 ps | +37.0 ps |
| kmc_csr (before the error-log submodule and the decode-error count change) | 19,793 | 2,585 | 0 | +531.4 ps | +88.2 ps | +964.7 ps | +48.2 ps |
| kmc_bank (before its split and the closed-bank swap) | 27,075 | 3,704 | 0 | +519.2 ps | +80.4 ps | +882.2 ps | +55.2 ps |
| kmc_cmdq (present tree) | 99,125 | 14,861 | 0 | +0.2 ps | +69.6 ps | +470.4 ps | +36.7 ps |
| kmc_ecc (present tree) | 59,011 | 8,704 | 4 | +1.3 ps | +89.7 ps | +521.0 ps | +40.3 ps |
| kmc_sched (pick pipeline, before the capped order) | 73,701 | 8,009 | 0 | -299.1 ps | +88.2 ps | +493.9 ps | +49.3 ps |

kmc_ecc holds each channel's check-byte cache in four fakeregfile_64x64
macros with bit write masks (136,463 cells when it was built from flops).

The whole single build (`make synth UNIT=kmc_single`, with the port
budgets, on the tree before the REFab payment, the capped order and the
queue and datapath rework) has 354,230 cells, 48,698 um2 and 16 macros, and
meets setup at floorplan. Its own ports keep 30% each way, and its worst
setup paths end inside kmc_sched (`row_cmd_row`).

| corner | worst setup | worst hold (before clock tree synthesis) |
|---|---|---|
| WC | +1.5 ps | +47.3 ps |
| BC | +866.8 ps | -2.3 ps |

With the old 30% port delays, on the tree before the switch's close step
waited for urgent refresh, it had 354,176 cells and 48,706 um2, with
+3.7 ps of WC setup, +854.0 ps of BC setup and the same hold figures.

`make synth` of the full build (1,037,431 cells, 144,972 um2, 82 macros,
on the tree before the same changes) got through Yosys and ABC, but its
floorplan timing repair ran out of memory (see Known issues).

### Layout

`make pnr UNIT=<module>` continues one module through placement, clock
tree, routing and the final reports, from the same config, SDC and port
budgets. Neither build fits the memory of our machine as one layout, so the
design is laid out unit by unit. Slack is on the final database with
extracted parasitics, over the paths to flops and to outputs. Cells include
the buffers and clock tree that the flow adds and leave out fill and tap
cells.

Units with thousands of pins have their own floorplans in `syn/config.mk`.
Their pins are placed three tracks apart on a core whose utilization is
lowered until the pins reach every side (kmc_bank 35%, kmc_cmdq_rd_cam 20%,
kmc_cmdq_wr_cam 45%, kmc_cmdq_age 10%, kmc_cmdq_hit 7%, kmc_cmdq_hazard
5%). The clock tree insertion is reported on the final database.

With the port budgets and the insertion delay of each unit, on the present
tree:

| unit (`make pnr UNIT=...`) | cells | area (um2) | utilization | WC setup (worst / total) | WC hold | BC setup | BC hold | DRC | insertion WC / BC | wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| kmc_pwr | 2,237 | 281 | 55% | +23.0 / 0 ps | +104.3 ps | +57.3 ps | +49.6 ps | 0 | 103 to 121 / 50 to 60 ps | 46 min |
| kmc_cmdq_count | 303 | 39 | 61% | +7.6 / 0 ps | +105.3 ps | +106.3 ps | +51.8 ps | 0 | 65 to 76 / 31 to 36 ps | 4 min |
| kmc_cmdq_issue (130 ps) | 549 | 77 | 81% | -68.2 / -1,259.9 ps | +68.3 ps | +40.6 ps | +35.2 ps | 0 | 88 to 107 / 41 to 49 ps | 12 min |
| kmc_cmdq_hazard (130 ps) | 2,769 | 354 | 11% | -174.4 / -22,671.2 ps | +59.9 ps | -48.9 / -1,382.6 ps | +24.9 ps | 0 | 106 to 128 / 58 to 76 ps | 49 min |
| kmc_cmdq_hit (no clock) | 4,119 | 515 | 11% | -114.9 / -4,356.4 ps | +245.7 ps | +75.9 ps | +209.6 ps | 0 | none | 14 min |
| kmc_arb (130 ps) | 8,020 | 952 | 59% | +100.5 / 0 ps | +99.5 ps | +249.6 ps | +49.6 ps | 0 | 139 to 158 ps (WC) | 30 min |

kmc_arb was laid out before the insertion delay of each unit, with 130 ps.
kmc_cmdq_issue and kmc_cmdq_hazard were laid out with 130 ps and their
figures of 97 and 117 ps have not been run. The setup failures of the
kmc_cmdq submodules are the paths of the read and write CAMs (the insert
fan-out, the line compares and the hazard decisions behind them), which
cross four unit boundaries. The sparse cores of kmc_cmdq_hazard and
kmc_cmdq_hit, sized by their pins, add wire delay (hazard -94.0 ps and hit
+29.3 ps at floorplan).

Layouts with the port budgets that did not finish:

| unit | stage reached | insertion (WC) | WC setup at that stage | note |
|---|---|---|---|---|
| kmc_bank | third attempt, first detailed routing pass (5.7 GB) | 269 to 302 ps | -3.8 / -12.6 ps after global routing | no hold buffers, no overflow |
| kmc_init | second attempt, second detailed routing pass (5.8 GB) | up to 231 ps | met after global routing | |
| kmc_ref | second detailed routing pass (3.1 GB) | up to 160 ps | met after global routing | |
| kmc_csr | stopped at the start of detailed routing | 192 to 221 ps | -7.8 / -32.5 ps after global routing (`store_index`) | |
| kmc_axi_port_rob | stopped in clock tree hold repair | | -59.3 ps (`s_axi_rdata`, register-file read data to the port) | |
| kmc_cmdq_age | stopped at the start of detailed routing | 396 to 469 ps | -205.3 / -518,615.5 ps after global routing | 1,128 hold buffers |
| kmc_cmdq_rd_cam | global routing repair | 290 to 356 ps | -311 ps (`bank_live`) | 250 hold buffers |

kmc_cmdq_wr_cam misses by 115.8 ps at floorplan (`bank_live`, through the
hold-count decrement and the bank decode) and kmc_sched by 164.7 ps
(`row_cmd_type`), so neither was laid out. kmc_axi_port_wbuf meets at
floorplan (+1.2 ps) and was not laid out. kmc_dp_read, kmc_dp_write and
kmc_ecc have no layout with the port budgets.

Hold repair keeps the flow's default limit of 20% of the instances, except
in kmc_axi_port_rob, kmc_dp_write and kmc_ecc (`syn/repair_limit.tcl`),
whose register-file write pins sat at 170 to 260 ps of clock tree in their
last layouts.

Earlier layouts with the old 30% port delays, on earlier trees:

| unit (`make pnr UNIT=...`) | cells | area (um2) | utilization | WC setup (worst / total) | WC hold | BC setup | BC hold | DRC | wall time |
|---|---|---|---|---|---|---|---|---|---|
| kmc_pwr (before the REFab payment) | 2,250 | 281 | 55% | +486.8 / 0 ps | +11.0 / 0 ps | +605.1 / 0 ps | +49.5 / 0 ps | 0 | 8 min |
| kmc_axi_port_split | 1,271 | 168 | 55% | +90.4 / 0 ps | +19.4 / 0 ps | +627.7 / 0 ps | +50.5 / 0 ps | 0 | 37 min |
| kmc_arb | 8,232 | 968 | 60% | +21.3 / 0 ps | +10.9 / 0 ps | +384.7 / 0 ps | +43.2 / 0 ps | 0 | 39 min |
| kmc_ref (before the per-rank postponed events) | 11,348 | 1,341 | 50% | +117.4 / 0 ps | +23.2 / 0 ps | +724.1 / 0 ps | +44.4 / 0 ps | 0 | 101 min |
| kmc_init (before its store read was registered) | 20,204 | 2,970 | 51% | -10.0 / -14.5 ps | +29.5 / 0 ps | +340.6 / 0 ps | +38.1 / 0 ps | 0 | 80 min |
| kmc_csr (before decode errors were counted two a cycle) | 20,622 | 2,717 | 53% | +387.4 / 0 ps | +37.6 / 0 ps | +538.8 / 0 ps | +45.5 / 0 ps | 0 | 236 min |


### Gate-level simulation

`make gls` records every port of kmc_single in a Verilator run of
top_gls_single and replays the inputs on the synthesized netlist in Icarus
with the ASAP7 cell models, once from unknown flops and with seeds 1, 2
and 3 for the start values of the flops that have no reset. The outputs are
compared in every cycle. On the netlist of the present tree (46,581 flops),
the replays from unknown flops and with seeds 1 and 2 match the RTL
recording in all 3,105 cycles and end in `GLS PASSED` (`make gls`). At reset release in
cycle 10 none of the 19,667 flops with a reset is unknown. Of the 26,899
flops without a reset, 25,123 are unknown when every flop starts unknown
and 1,024 with seeds 1 and 2. The replay with seed 3 had not finished on
this netlist when these figures were taken.
The flop classes and the unknowns traced are in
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
| full | 546/548 (99.6%) | 1045/1046 (99.9%) | kmc_ecc_scrub 90.0% of lines, kmc_dp_rmw 93.8% of lines, kmc_pwr_channel 97.5% of branches | `kmc_cmdq_cover.read_cam_full`, excluded (see Known issues) |
| single | 476/476 (100%) | 820/823 (99.6%) | kmc_pwr_channel 97.5% and kmc_axi_port_wbuf 98.1% of branches | none |

`make coverage` runs the tests of `make perf` as well and adds toggle
counts, which have no target and slow a test six to seven times.

### CI time

A clean-clone `.ci/run` (`make ci JOBS=8`) with an empty HOME passed its
static, test, formal and mutant stages in 62 min and 11,262 s of CPU time,
while four layouts and a gate-level run shared the machine (load 16 to
20). Its coverage stage failed on three stale exclusions and the unhit
full-build read CAM cover point, and on the names of three failing seeds
that lacked the single-build suffix. After those fixes `coverage-check`
passed on the counts of that run, with the three renamed tests run again.

| stage | wall | CPU |
|---|---|---|
| static (`lint`, `elab`) | 386 s | 269 s |
| `test` (145 passed, 3 listed known failures) | 2,376 s | 6,974 s |
| `coverage-check` | 4 s | 2 s |
| `formal` | 206 s | 566 s |
| `mutants` (49 killed, 7 proved equivalent, 2 waived) | 762 s | 3,451 s |

## Known issues

Every test of `make test` passes on the present tree except the three seeds of `top_live_changes` on the single build listed below, and all 13 tests of `make perf` pass on the present tree.

- `top_live_changes_1104_single` misses the switch cost (759 cycles against 600). A REF0 COMMIT that lowers P while a switch closes the ranks under all-bank refresh takes effect at once, as the specification says, so up to four REFABs of tRFCab each are paid before SRE.
- `top_live_changes_1133_single` misses the switch cost (724 cycles) for the same reason, at a 2x refresh rate.
- `top_live_changes_1134_single` misses the switch cost (607 cycles) for the same reason.
- 15 flops of the kmc_single netlist are named only by number and match no RTL register, so `make gls` does not check them for reset (3 of them are unknown at reset release when every flop starts unknown, none with seeds 1 to 3).
- kmc_sched misses setup at its own boundary after three attempts. The pick pipeline left -299.1 ps with the old 30% port delays. Registering the refresh, maintenance and MR4 poll requests reached -248.5 ps but placed a REFpb within tpbR2pbR of the rank's last one in top_irq, so it was taken out again. With the port budgets the present tree misses by 164.7 ps, on paths that end at the row pick register (`row_cmd_type`, `row_cmd_bank`, `make synth UNIT=kmc_sched`).
- `make synth` of the full build (1,037,431 cells) has no floorplan timing. Its floorplan timing repair was killed by the kernel for memory, and a floorplan without repair leaves nets of fanout up to 2,925 unbuffered, so its slack (-11,159.9 ps) is no timing figure. Its worst path runs from kmc_dp_ecc through kmc_dp_rmw to the check-byte RAM write data of kmc_ecc in 12 logic levels.
- The single build's -2.3 ps of BC hold is a figure before clock tree synthesis, which only a layout repairs.
- kmc_cmdq meets setup at its own boundary by only +0.2 ps and kmc_ecc by +1.3 ps (both with the old 30% port delays), and kmc_ecc lost 129 ps in its split because the read-modify-write queue head crosses the `kmc_ecc_intq` boundary twice.
- Timing hazards found by reading are not yet measured in the whole build: the token update of kmc_arb, the release path of the read reorder buffer, the address map feeding the take and pops of a port in one cycle, the `wake` hint from the AXI valids to kmc_pwr_channel, and R data from the RAM to the port outputs. The early tag compare (+302.0 ps) and the free count (+296.8 ps) of kmc_ecc meet at its own boundary.
- The clock tree insertion figure of each unit assumes that the tree of the whole build balances every sink. Units without a layout keep 130 ps, and BC hold at unit inputs is optimistic because BC trees are about half as long as WC trees.
- The combinational shares of `syn/port_budget.tsv` come from reading the RTL, and the flat 10% for wrapper logic likely understates the SEC-DED decoder into kmc_dp_read and kmc_map into kmc_axi_port_rob. The rows of kmc_cmdq, kmc_ecc and kmc_sched were written before their rework and have not been revisited.
- Only kmc_arb has a finished layout with the port budgets. kmc_init and kmc_bank were stopped in detailed routing (6.6 and 7.2 GB at 20,000 to 27,000 cells), and kmc_dp_read, kmc_dp_write, kmc_axi_port_rob, kmc_axi_port_wbuf, kmc_ecc, kmc_sched and the kmc_cmdq submodules have no layout. The older layouts of kmc_pwr, kmc_ref and kmc_csr predate their present RTL.
- kmc_dp_write, kmc_dp_read, kmc_axi_port_wbuf and kmc_axi_port_rob have no layout after two attempts each with the old port delays (global routing overflow, or stopped for time in detailed routing), and the raised hold buffer limit stays for kmc_axi_port_rob, kmc_dp_write and kmc_ecc without a layout with the port budgets to show it is still needed.
- A switch that starts with per-2-bank debt +31 and P = 1 needs four REFabs of tRFCab each, about 644 cycles against 600 (worked by hand, no test). In all-bank granularity a REFab still pays only one refresh, so a debt far above P costs one tRFCab each.
- Refresh that turns urgent again between the close of a switch and SRE is still paid by per-bank refreshes. Paying it by REFab too raised the cost in top_live_changes from 122 to 279 cycles for one switch, so it was not kept.
- The testbench counts a REFab payment by the debt that its own count of elapsed intervals gives, and the C model keeps debt only in the tests that tell it L; nothing compares the model's debt with the design's beyond the accept of the switch in top_switch_debt.
- The capped-wait bound of the specification grows by 2 x Tcol for every MR4 poll, so the seven sched_unit seeds pass it with the old scheduler as well; only the directed case of capped reads beside a capped write stream fails without the capped order.
- The proof `formal-kmc_sched` takes 106 s in `make ci` but 327 s at a load of about 30, against the 600 s limit of each proof, and timed out once at a load of 33.
- The new state and refresh properties of kmc_bank are proved at rank 0 with two banks only, and not in the kmc_sched proof.
- `.ci/run` was not measured on two cores with nothing else running. The last clean-clone run used 11,262 s of CPU time at a load of 16 to 20 (4,964 s unloaded before the tests counted coverage), so on two cores it needs between about 50 and 94 minutes.
- Mutant rows 62 to 64 each build a whole single-build testbench (about 320 s of CPU), so on a loaded machine they can exceed the 900 s limit of a mutant run and count as not killed.
- Mutant rows 10, 15 and 20 are still proved equivalent by SymbiYosys miters of the mutated unit, not by eqy or mcy as the requirements name. Row 15 holds only under the APB protocol, which eqy cannot assume, and at a load of about 30 eqy proved row 20 in 460 s and did not finish row 10 in 600 s, against 10 s and 64 s for their miters.
- Rows 6, 10, 14 and 38 are equivalent only where the consumer reads the mutated field, with its valid (row 6 also with an MRW or MRR in the slot, row 10 with an MRW). In the cycle after a reset the raw port differs, so eqy proves rows 6, 14 and 38 with that port replaced by the field as a bound observer passes it on.
- `make coverage`, which adds the tests of `make perf` and toggle counts, was last run on an earlier tree and takes about two hours at `JOBS=3`, because toggle counts slow a test six to seven times.
- kmc_cmdq.v is 939 lines, of which about 250 are logic and the rest ports, declarations and instance connections.
- The duplicates scan still finds 461 pairs in rtl/ and 268 in dv/. In rtl/ they are port lists that Verilog-2005 makes every module declare, the connections of sibling instances that share nets, and per-slot register code for different state in kmc_axi_port_rob and kmc_axi_port_wbuf. In dv/ they are mostly port declarations and test steps of the same shape on other signals, plus a few exact repeats not yet shared: stimulus pulses on different signals, end-of-test lines, the PHY slot decode loop of tb_kmc_bank and tb_kmc_sched, and the kmc_dp instance of its two testbenches.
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
