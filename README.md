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

## Known issues
