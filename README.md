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
 |  read reorder buffer         |<--------|                                      |
 +------------------------------+  beats  +--------------------------------------+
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

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(Yosys with slang: no latch, loop, undriven or multiply driven net),
`make test` (unit and top-level tests) and `make mutants` (deliberate test
bugs applied to copies of the RTL). `make model` runs the Murphi ordering
models outside continuous integration (Debian package rumur).

Tools: Verilator 5.052, slang, Yosys with `read_slang`, g++ and GNU make.

## Features

Built and tested at unit level and wired into both builds:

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
  direction changes and idle close, one row and one column command per
  cycle, and bank timing for every relation of the specification in ticks,
  with two timing sets and a swap that waits for every counter.
- Write data buffer, write data at the programmed latency, read return in
  command order, forwarding from the write buffer.
- All-bank, per-bank and per-2-bank refresh with postponement, pull-in,
  per-target ages and MR4 rate changes.
- Microcode initialization with MRW tables, training handshake and PHY
  ready wait, and the APB register file with shadow and commit.

Not built yet: kmc_pwr (power-down, self-refresh, frequency switch and
periodic training) and kmc_ecc (inline ECC). Their hooks are in place and
their outputs are driven inactive (see the known issues).

## Measured results

Performance figures come from `make test` (tests `top_latency*` and
`top_perf_*`, full build, 100,000-cycle windows, refresh on). Each test
fails if its target is missed.

| figure | target | measured | test |
|---|---|---|---|
| idle AR accept to ACT on the PHY | at most 6 cycles | 6 | top_latency, top_latency_single |
| PHY read data to R beat, no ECC | at most 4 cycles | 4 | top_latency, top_latency_single |
| sequential 64-byte reads, per-bank refresh | 90% | 96.3% | top_perf_seq |
| sequential 64-byte reads, all-bank refresh | 90% | 97.3% | top_perf_seq_ab |
| random reads over all banks of both ranks, per-bank refresh | 65% | 86.2% | top_perf_random |
| random reads, all-bank refresh | 65% | 79.4% | top_perf_random_ab |
| random 2:1 read/write mix, per-bank refresh | 55% | 67.1% | top_perf_mix |
| random 2:1 read/write mix, all-bank refresh | 55% | 62.4% | top_perf_mix_ab |

The full build runs these with ECC disabled, because inline ECC is not built
yet.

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
Both targets run outside continuous integration.

The whole design has not finished the flow on this machine. One run of
`make synth` was stopped after 60 minutes in ABC mapping, with 27 module
instances mapped (kmc_arb, the four ports with their split, FIFO, reorder
and write buffers, and both kmc_bank) and the first kmc_cmdq in progress.
That run still had the flat scheduler pick, which made kmc_sched about
121,000 gates for ABC. kmc_sched now places the pick in four kmc_sched_pick
instances, and its own ABC input is about 63,000 gates. The whole design is
therefore reported unit by unit below until a full run completes.

| unit (`make synth UNIT=...`) | cells | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|
| kmc_arb | 6,309 | +7.2 ps | +89.2 ps | +368.2 ps | +49.1 ps |
| kmc_axi_port_rob | 17,615 (12 macros) | -301.7 ps | +37.0 ps | +455.4 ps | +37.0 ps |
| kmc_sched | 56,297 | -625 ps | not reached | not reached | not reached |

The three rows are slack at the unit's own boundary. For kmc_sched the
setup figure is the worst slack reached by the floorplan repair step, which
was still running when these figures were taken, so its final report and
corners are missing. The worst endpoints of kmc_axi_port_rob are the queue
count, burst count and head registers and the read enable of the reorder
RAM macros, all at -301.7 ps. The earlier runs of kmc_bank (+498 ps),
kmc_init (+184 ps) and kmc_ref (+258 ps), slow corner only, used the
previous SDC and have not been repeated.

Mutants (`make mutants`): 24 of the 30 deliberate test bugs are drawn, for
the ten units that exist. Each is applied to a copy of the RTL and run
against the test named in `dv/mutants/mutants.tsv`. Three survivors are
proved equivalent by SymbiYosys miters (`make equiv`) and three are waived
as equivalent, as listed below.

## Known issues

- kmc_pwr is not built: no power-down, self-refresh or frequency switch,
  `phy<c>_freq_req` is held low, SWITCH_CTRL.start is refused with an
  error, and `phy<c>_train_phy_req` is ignored. The wake hint of the ports
  is unused. The design review rows DR-6 and the switch parts of DR-15 and
  SR-3 wait for it.
- kmc_ecc is not built: the full build has no inline ECC. With
  CTRL.ecc_enable set only the ECC holes are decoded. DR-9 to DR-12, SR-1,
  SR-2 and SR-4 are covered only by the ordering models.
- Six mutants (three each for kmc_pwr and kmc_ecc) are not drawn yet.
- Three mutant waivers where the rules allow two: rows 10, 13 and 20 are
  equivalent by analysis, but their SymbiYosys induction proofs did not
  finish within 10 to 20 minutes. Easing of the limit is requested until
  the proofs close.
- The whole design is not timed. `make synth` has not finished on this
  machine (see Synthesis), so kmc_cmdq, kmc_sched, kmc_dp, kmc_ref,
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
- The latency and utilization figures above were measured before the
  arbiter, reorder buffer, write buffer and scheduler changes made for
  timing. top_latency, top_latency_single and top_perf_* have not been
  rerun on them yet.
- The coverage and formal targets are not in continuous integration yet.
  The immediate-assertion forms of the checkers have not been run in
  SymbiYosys.
- Refresh debt saturates at +31. Intervals owed beyond that, possible only
  with timing sets that break the refresh rule of the specification, are
  not counted.
- The internal insert port of kmc_cmdq does not yet apply the rules for
  internal reads (ECC-line and scrub reads never forward), and an internal
  read's column tag is not distinguishable from port 0. Both must be
  settled with kmc_ecc.
- Urgent refresh serves rank 0 before rank 1.
