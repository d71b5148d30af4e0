Kamancheh-DMC interface specification
=====================================

Kamancheh-DMC is one synchronous block on the controller clock ``clk`` with
one synchronous active-low reset ``rst_n``. The DRAM command clock runs at
twice ``clk``, so every controller cycle carries two command ticks (slot 0
and slot 1). Every DRAM timing value is programmed in ticks. At the top
operating point a channel moves 256 bits per cycle, so one 64-byte line is
one RD or WR command and two cycles (four ticks) of data bus.

Two builds come from one RTL. Each wrapper sets the parameters of kmc_top
and has none of its own:

=====================  ==============  ======================
kmc_top parameter      full build      single-channel build
=====================  ==============  ======================
``NUM_PORTS``          4               1
``NUM_CHANNELS``       2               1
``ECC_PRESENT``        1               0
wrapper module         kmc_full        kmc_single
file list              rtl/kmc_full.f  rtl/kmc_single.f
=====================  ==============  ======================

Both builds have two ranks per channel. The rank count is the macro
``KMC_RANKS`` of ``rtl/kmc_defs.vh`` and is not a parameter.

Shared widths and encodings are in ``rtl/kmc_defs.vh``. The software view of
the registers is ``sw/kmc_regs.h``.

Top-level ports
---------------

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ===  =====  ==================================================
port       dir  width  meaning
=========  ===  =====  ==================================================
clk        in   1      controller clock
rst_n      in   1      synchronous reset, active low
irq        out  1      level interrupt, OR of enabled IRQ_STATUS bits
=========  ===  =====  ==================================================

AXI4 slave ports
~~~~~~~~~~~~~~~~

Each port ``p`` (0 to ``NUM_PORTS`` - 1) is a full AXI4 slave with the prefix
``s<p>_axi_``. Widths: address 40, data 256, strobe 32, ID 8, length 8.

=================  ===  =====  ============================================
port               dir  width  meaning
=================  ===  =====  ============================================
awid               in   8
awaddr             in   40
awlen              in   8      INCR up to 256 beats, WRAP 2, 4, 8 or 16
awsize             in   3      1 to 32 bytes, narrow transfers allowed
awburst            in   2      FIXED, INCR, WRAP
awlock             in   1      exclusive served as normal, OKAY
awcache            in   4      ignored
awprot             in   3      ignored
awqos              in   4      QoS value, mapped to a class
awurgent           in   1      sideband, sampled with AW
awvalid            in   1
awready            out  1
wdata              in   256
wstrb              in   32
wlast              in   1
wvalid             in   1
wready             out  1
bid                out  8
bresp              out  2      OKAY, SLVERR, DECERR
bvalid             out  1
bready             in   1
arid .. arqos      in          as for AW
arurgent           in   1      sideband, sampled with AR
arvalid            in   1
arready            out  1
rid                out  8
rdata              out  256
rresp              out  2      per beat
rlast              out  1
rvalid             out  1
rready             in   1
=================  ===  =====  ============================================

The rules at these ports:

* No ready output is asserted while ``rst_n`` is low, and AW, W and AR stay
  not ready until the initialization routine has ended (STATUS.init_done).
* A WRAP burst must have an aligned start address and a length of 2, 4, 8
  or 16 beats. INCR bursts may cross 4 KB. Such bursts are served, but their
  outcome is the AXI-undefined one of the address sequence we compute.
* W beats may arrive before their AW. Every W beat is accepted in order of
  the AW it belongs to.
* ``awurgent`` and ``arurgent`` mark every line of the burst as urgent when
  the port's QoS setting enables urgency.
* B responses of one ID are returned in AW order, R data of one ID in AR
  order. Responses of different IDs may come in any order.
* In an idle controller the ACT for a read to a closed bank of an awake
  rank is on the PHY 6 cycles after the cycle of the AR handshake, and PHY
  read data reaches its R beat 4 cycles after the cycle in which it is on
  the PHY (6 with ECC). Both are plain differences of cycle numbers. Idle
  means no request queued, the target bank closed, its rank awake, the
  port's token bucket not empty, the channel's traffic not held for a
  power entry, training or switch, no refresh, MR4 poll or maintenance
  command on the channel, and with ECC a free check-byte cache entry.
* Every beat's RRESP is that of its line: OKAY, DECERR for a line beyond the
  mapped capacity or in an ECC hole, SLVERR for an uncorrectable ECC word in
  that beat. BRESP is DECERR if any line of the burst was a decode error,
  else SLVERR if any line was poisoned, else OKAY.

APB4 register port
~~~~~~~~~~~~~~~~~~

===============  ===  =====  ===========================================
port             dir  width  meaning
===============  ===  =====  ===========================================
apb_psel         in   1
apb_penable      in   1
apb_pwrite       in   1
apb_paddr        in   12     byte address, bits 1:0 ignored
apb_pwdata       in   32
apb_pstrb        in   4      byte strobes of a write
apb_pprot        in   3      ignored
apb_prdata       out  32
apb_pready       out  1
apb_pslverr      out  1
===============  ===  =====  ===========================================

The APB port answers in the first cycle after reset ends. Every access
takes three cycles: PREADY is low in the first cycle of the access phase.
PRDATA is zero for writes and for accesses that end with PSLVERR.

PHY interface
~~~~~~~~~~~~~

Per channel ``c`` the prefix is ``phy<c>_``. Fields of the two slots are
packed with slot 0 in the low bits.

==================  ===  =====  ============================================
port                dir  width  meaning
==================  ===  =====  ============================================
cmd_valid           out  2      a command in the slot
cmd_type            out  2x4    command encoding below
cmd_rank            out  2x1
cmd_bank            out  2x4    bank group in bits 3:2, bank in bits 1:0
cmd_row             out  2x18   row of ACT
cmd_col             out  2x5    line column (64-byte unit within the row)
cmd_mra             out  2x8    mode register address of MRW and MRR
cmd_mrd             out  2x8    mode register data of MRW
wr_valid            out  1      a write data beat
wr_data             out  256
wr_mask             out  32     byte mask, 1 means the byte is not written
rd_valid            in   1      a read data beat
rd_data             in   256
train_req           out  1      training step request, held until ack
train_step          out  4      step code, stable while train_req is high
train_ack           in   1      one-cycle pulse, ends the step
train_phy_req       in   1      PHY asks for periodic training, level
freq_req            out  1      frequency change request, held until ack
freq_point          out  2      target operating point
freq_ack            in   1      one-cycle pulse, PHY locked at the target
dram_reset_n        out  1      DRAM reset pin level
ready               in   1      PHY ready (after its own calibration)
==================  ===  =====  ============================================

Command encodings (``cmd_type``):

=====  ======  =============================================
code   name    fields used
=====  ======  =============================================
0      NOP     (slot empty, ``cmd_valid`` low)
1      ACT     rank, bank, row
2      RD      rank, bank, col
3      WR      rank, bank, col
4      PRE     rank, bank
5      PREA    rank
6      REFAB   rank
7      REFPB   rank, bank
8      REFP2B  rank, bank (bank and bank + 8, bank 0 to 7)
9      PDE     rank
10     PDX     rank
11     SRE     rank
12     SRX     rank
13     MRW     rank, mra, mrd
14     MRR     rank, mra
=====  ======  =============================================

Slot rules:

* Slot 0 carries row and maintenance commands, slot 1 carries RD and WR.
* An ACT is presented in slot 0 and fills both ticks of its cycle, so slot 1
  of that cycle is empty.
* The tick of a command in slot ``s`` of cycle ``t`` is ``2t + s``. An ACT's
  tick is that of slot 0.
* Write data for a WR in cycle ``t`` is presented with ``wr_valid`` high in
  cycles ``t + WL`` (bytes 0 to 31 of the line) and ``t + WL + 1`` (bytes 32
  to 63), where WL is the write latency field of the timing set in force.
  WL is 2 to 63 cycles.
* Read data of RD and MRR commands returns on ``rd_valid`` as two beats per
  command, in command order, at a latency the PHY chooses (the testbench
  PHY uses the RL field). The first beat holds bytes 0 to 31. MRR data is in
  bits 7:0 of its first beat.
* The first beat of a read in cycle ``t`` must come in a cycle from
  ``t + 1`` to ``t + RL``, where RL is the RL field of the timing set in
  force (1 to 255 cycles). Because the beats of one read hold the data bus
  for two cycles, at most ``floor((RL + 2) / 2)`` reads are then in flight,
  and the controller holds 128, the count at RL 255.
* ``train_req``, ``freq_req``: the controller raises the request with its
  code stable and holds it until the one-cycle acknowledge, then lowers it in
  the next cycle. A new request may follow one cycle later.
* ``freq_req`` is raised only while every rank of the channel is in
  self-refresh.
* ``train_phy_req`` stays high until the next training acknowledge.
* ``dram_reset_n`` is low from reset until the initialization microcode
  releases it. Refresh, MR4 polls, scrubbing, power-down and AXI traffic
  wait for STATUS.init_done. The engine does not wait for
  ``dram_reset_n``, so a routine must place no command between RESET 0 and
  RESET 1, and RESET may appear only in the initialization routine.

Protocol timing relations
-------------------------

Every command on the PHY slots must satisfy the relations below, each under
the timing set in force when the later command issues. A relation
``A -> B: T`` means that command B at tick ``b`` requires ``b - a >= T`` for
every earlier command A at tick ``a`` in the scope given. Bank state is as
in the timed Petri net of the reference document (DRAMPyML: A Formal
Description of DRAM Protocols with Timed Petri Nets, section on the net's
places and arcs): ACT puts a token in the bank's ACTIVE place, PRE removes
it and PREA removes every token of the rank.

State rules:

* ACT requires its bank closed. RD, WR and PRE require their bank open.
* REFPB requires its bank closed, REFP2B both banks of its pair closed,
  REFAB, PDE and SRE every bank of the rank closed.
* In power-down only PDX is legal for that rank, in self-refresh only SRX.
* At most one command per tick, and ACT takes both ticks of its cycle.

=================================  ============  =====================
relation                           field         scope
=================================  ============  =====================
ACT -> ACT                         tRC           same bank
ACT -> RD, WR                      tRCD          same bank
ACT -> PRE, PREA                   tRAS          same bank (PREA: rank)
PRE -> ACT, REFPB, REFP2B          tRPpb         same bank
PREA -> ACT, REFPB, REFP2B, REFAB  tRPab         same rank
PRE -> REFAB                       tRPpb         same rank
RD -> PRE, PREA                    tRTP          same bank (PREA: rank)
WR -> PRE, PREA                    tWR           same bank (PREA: rank)
ACT -> ACT                         tRRD          same rank, other bank
ACT -> ACT (5th)                   tFAW          same rank, any 5 ACTs
ACT -> REFPB, REFP2B               tRRD          same rank
RD -> RD, WR -> WR                 tCCD_L        same rank, same bank group
RD -> RD, WR -> WR                 tCCD_S        same rank, other group
RD, MRR -> WR                      tRTW          any rank
WR -> RD, MRR                      tWTR_L        same rank, same group
WR -> RD, MRR                      tWTR_S        same rank, other group
RD, WR, MRR -> RD, WR, MRR         tCCD_R        other rank
REFAB -> any                       tRFCab        same rank
REFPB, REFP2B -> ACT               tRFCpb        refreshed bank
REFPB, REFP2B -> ACT               tpbR2act      same rank, other bank
REFPB, REFP2B -> REFPB, REFP2B     tpbR2pbR      same rank
MRW -> MRW                         tMRW          same rank
MRW -> any but MRW                 tMRD          same rank
MRR -> any                         tMRR          same rank
PDE -> PDX                         tCKE          same rank
PDX -> any                         tXP           same rank
SRE -> SRX                         tSR           same rank
SRX -> any                         tXSR          same rank
=================================  ============  =====================

For tCCD and tWTR an MRR counts as a read in every bank group, so tCCD_L
and tWTR_L apply to it. tWR and tWTR count from the WR command, so the
firmware includes the write data, 2 * WL + 4 ticks, in both. A swap of
timing sets waits until every interval of the old set has run out and then,
with no command placed, until every relation from a command before the swap
also meets the new set's value, so the commands after the swap meet the new
set's values from the commands before it.

The firmware must program tCCD_S and tCCD_R of at least four ticks,
because a line holds the data bus for two cycles, and tRC >= tRRD,
tRFCpb >= tpbR2act, tCCD_L >= tCCD_S and tWTR_L >= tWTR_S. Other values
are obeyed but make the controller wait longer than needed.

Refresh
-------

Each rank has a refresh interval set by the timing set's granularity field:
tREFI for all-bank refresh, tREFIpb for per-bank refresh (REFPB to banks 0
to 15 in rotation, so a rotation is 16 commands) and tREFIp2b for per-2-bank
refresh (REFP2B to pairs 0 to 7 in rotation, 8 commands a rotation). A
rotation interval is tREFI for all-bank, 16 x tREFIpb and 8 x tREFIp2b.
After reset the rotation starts at bank 0 (pair 0).

The refresh clock advances at the tick rate scaled by the MR4 rate code
(bits 1:0 of the MR4 value returned by MRR): 0 for 1x, 1 for 2x, 2 and 3
for 4x. Each rank keeps its own code. The controller polls MR4 (mode
register 4) by MRR when REF0.mr4_enable is set: first in the cycle the bit
is set, then once every REF1 cycles (0 acts as 1), alternating between the
ranks. A poll that falls due while the previous one is still waiting to
issue is skipped. A poll that falls due while its rank is in self-refresh
is skipped too, and the next one goes to the other rank.
A new code applies from the cycle its MRR data returns, and the past is not
rescaled. Every MRR of MR4 sets the code of its rank, a microcode MRR as well
as a poll, so a rank that is hot at boot runs at its rate from the init
routine's read of MR4 and does not wait for its first poll.

A poll that has waited 32 cycles for its MRR becomes urgent. From then on
no RD or WR is placed, no ACT, PRE or refresh that is not urgent goes to the
polled rank, and the MRR takes the first legal slot ahead of urgent
refresh. The MRR of a poll is therefore on the PHY at most
64 cycles after the poll falls due, under any traffic, provided tWTR_L,
tCCD_L and tCCD_R are at most 40 ticks. Cycles in which the polled rank is
within tRFCab of a REFAB, in power-down or self-refresh, or held by a
frequency switch or by initialization are not counted.

The firmware must give refresh room to keep up at the 4x rate, with both
ranks urgent at once and row hits on every bank. One refresh of a rank
needs a service time S, the larger of two waits:

* the spacing between refreshes of the rank, tRFCab for all-bank and
  tpbR2pbR for per-bank and per-2-bank refresh,
* the close of an open target, the largest of tRAS, tWR and tRTP plus tRPab
  for all-bank or tRPpb for the other granularities.

The refresh interval of the granularity, divided by 4, must be at least
S + 16 ticks. The 16 ticks cover the request pipeline and the row commands
of the other rank and of an MR4 poll that can come first. Spacing alone is
not enough, because an interval that holds tpbR2pbR but not the close of
the next target lets debt climb without bound under row hits.

Debt saturates at +31. A refresh interval that elapses while the rank's
debt is already at +31, with no refresh of the rank in the same cycle, is
not counted and is a refresh overrun. It counts in CNT_REF_OVERRUN, is
logged in REF_ERR and sets IRQ_STATUS.ref_overrun. An interval that meets a
refresh in the same cycle is counted, so debt stays at +31. Overruns occur
only under a timing set that breaks the rule above.

An interval and a refresh of the same rank in one cycle are both judged by
the debt at the start of that cycle. The interval counts in
CNT_REF_POSTPONED when that debt is 1 or more, and the refresh counts in
CNT_REF_PULLIN when that debt is 0 or below.

The interval phase is held as a fraction of the current interval, and ages
as whole intervals, so both keep their meaning when the tick length
changes. The phase step is rounded up, so the refresh clock runs slightly
fast, never slow. Refresh intervals must be at least 8 ticks. The refresh
clock and the ages start in the cycle in which STATUS.init_done rises, and
no earlier than 26 cycles after reset. Until then every age and the phase
are zero.

The firmware must program a postponement limit of at least 1, because at
0 every target is at its age limit at all times and refresh never pauses.

The rules, with P the postponement limit and L the pull-in limit of REF0:

* Debt per rank rises by one every refresh interval of its granularity and
  falls by one with every refresh command to the rank. Per-bank and
  per-2-bank commands go to the rotation's current target.
* A REFAB that pays owed refresh after the PREA of a switch or a training
  job counts as one full rotation of the granularity in force.
  Every target's age restarts, and debt falls by the number of targets per
  rotation (16 per-bank, 8 per-2-bank, 1 all-bank) but not below -L. A debt
  that is already below -L stays where it is. The rotation pointer does not
  move, and an interval of the same cycle is counted after the fall.
* A refresh is requested while debt is positive or the target is at its
  age limit. Otherwise it is a pull-in, allowed only while the target has
  no queued request and debt is above -L. A refresh at the age limit is
  requested at any debt, so it can take debt below -L. Debt stops at -32.
* Every target (rank, bank or pair) has an age, the refresh time since its
  last refresh. A refresh becomes urgent when debt reaches P or the target's
  age reaches P rotation intervals. Urgent refresh blocks ACT and column
  commands to its target and precharges it. While a refresh of a rank is
  urgent, and while its debt is at P or a target of the rank is at its age
  limit, every command of a microcode routine or of kmc_pwr to the rank
  (MRW, MRR, PRE, PREA, refresh, PDE and SRE) waits, also in the cycle
  after each refresh grant. PDX and SRX do not wait, because the refresh
  needs the rank awake. kmc_pwr presents none of its own commands but PDX
  and SRX for such a rank and withdraws one that is waiting, so a command
  of the other rank is not kept behind it.
* The deadline is an age of P + 1 rotation intervals, measured in refresh
  time. No bank may reach it. The testbench checks this for every bank.
* Debt and ages stand still from SRE to SRX, because the device refreshes
  itself in self-refresh but does not pay the debt owed before. The refresh
  clock and the MR4 rate code of the rank stand still with them.

Refresh and MR4 polling start when initialization has ended (STATUS.init_done)
and REF0.enable (REF0.mr4_enable for polling) is set. The refresh deadline
of every bank counts from the cycle in which STATUS.init_done rises, because
no refresh is issued before it and no data is stored before it. A DRAM
reset starts the count again at the end of the next initialization. The
firmware must set REF0.enable soon after STATUS.init_done, because the
banks age from then on. Refresh stops while
REF0.enable is low. Debt then holds and ages keep running. A COMMIT that
lowers L below the current debt allows no pull-in until debt is above the
new -L, and one that lowers P to the current debt or below makes the refresh
urgent at once.

Refresh across a frequency switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every rank is in self-refresh when the timing sets swap, so debt and ages
are frozen. The new set's intervals and granularity are used from the swap.
The interval phase keeps its fraction of an interval, and the controller
does not leave self-refresh before the phase step of the new interval is
ready. When the granularity changes at the swap, the refresh state of each
rank is converted once. The new ages and rotation show from the cycle after
the swap and the new debt from the third cycle after it, while the rank is
still in self-refresh.

* The age of each new target starts from the largest age among its banks
  (an all-bank age is the age of every bank, a pair takes the larger of its
  two banks). Going to R times more targets per rotation (R is 2, 8 or 16),
  the new age is R times that age plus the part interval since the rank's
  last interval tick, in new intervals and rounded up: ceil(f x (R - 1)),
  with f the phase as a fraction of an interval. Going to R times fewer
  targets, the new age is that age divided by R and rounded up. Ages
  saturate at 511.
* Debt becomes A - P x (T - 1) + 1, but no lower than -L and no higher
  than +31, with A the largest new age of the rank, T the new number of
  targets per rotation (1, 8 or 16), P the postponement limit in force at
  the swap and L the pull-in limit in force two cycles after it.
* The rotation goes on from the target that holds the bank the old
  rotation pointed to. From per-2-bank to per-bank it goes on at bank p of
  pair p, and from all-bank it starts at bank 0 (pair 0).

The new ages never understate the refresh time of a bank, because the part
interval is counted. Debt reaches P no later than one interval before the
oldest new age reaches the age limit of P x T intervals, so the rotation is
urgent in time to refresh targets of equal age, one an interval, before any
of them reaches the deadline. A rank whose targets are all below the age limit
leaves the conversion with debt at most P + 1, so no interval is lost to
saturation while tXSR runs. Two worked cases, from all-bank to per-bank of
the same rotation interval:

===========================  ======  ======  =============  =============
all-bank state at the swap   P       L       per-bank ages  per-bank debt
===========================  ======  ======  =============  =============
age 0, phase 0.89            1       0       14             0
age 3, phase 0.5             8       2       56             -2 (from -63)
===========================  ======  ======  =============  =============

Refresh that is urgent when the switch has closed a rank is paid by REFAB
before SRE, so every rank enters self-refresh with debt below P and its
rotation target below the age limit, unless a COMMIT that makes a refresh
of the rank urgent takes effect in the last two cycles before the SRE is on
the PHY. That refresh is paid after SRX.

Settings committed while a switch runs are used from the cycle after the
COMMIT, as at any other time. Because no MR4 poll is issued while traffic
is held and a rank's refresh state stands still from SRE to SRX, REF0 and
REF1 values committed after a rank's SRE act on its debt and ages from its
SRX on, and the MR4 rate code in force at SRE stays until the first poll
result after traffic resumes. A REF0 value committed before SRE that
lowers P can leave a rank with urgent refresh, which is then paid by
REFAB before SRE and adds to the switch cost.

For the event counters, a refresh interval that elapses while the rank
already owes at least one refresh counts as postponed, and a refresh issued
with debt zero or below counts as pulled in.

Address map
-----------

The map works on the 40-bit byte address. Each of channel, rank, bank group
bit 0 and 1, and bank bit 0 and 1 is one address bit selected by a 6-bit
position (6 to 39). The channel, bank group and bank bits are then XORed
with the parity of the address bits 39:8 selected by their hash masks (mask
bit ``i`` selects address bit ``8 + i``). The rank bit has no hash mask. The
row is ``row_bits`` consecutive address bits from its position (at most 18),
the line column five consecutive bits from its position. Fields
not used by a build (channel in the single-channel build) are ignored. The
map must be programmed so that no two used addresses collide.

A line is a decode error when its address is at or above 2 to the power
``cap_log2``, or, while ECC is enabled, when its line column is 28 to 31.

.. include:: ordering.rst

Registers
---------

All registers are 32 bits at word offsets. Reserved bits read zero and
ignore writes. An access to an offset not listed, a write to a read-only
register, a write to the active timing set or to the map after
initialization has ended, and a write to the microcode store or MRW tables
while the microcode engine is busy all end with PSLVERR and have no effect.

Registers marked S are shadowed: a write goes to the shadow copy, which
reads back, and a write of 1 to COMMIT bit 0 copies every shadow to the
active copy in one cycle. The active copy is what the units use.

Every register resets to zero except ID and TRAIN_TIMEOUT (0x00FFFFFF).
The microcode store and the MRW tables are cleared by reset as well.
Timing-set words 11 to 15 read zero and ignore writes.

The single-channel build keeps the same map with these differences:

* The QoS registers and the per-port line counters of ports 1 to 3 end
  with PSLVERR.
* CTRL.ecc_enable reads zero, and MRR_RESULT 15:8, ECC_ERR_INFO.channel
  and the ECC counters stay zero. The ECC and scrub registers are still
  listed and shadowed.

More rules of the register file:

* A write takes effect at the end of its first access cycle (PREADY low),
  except a write to the microcode store or the MRW tables, which takes
  effect at the end of its second access cycle (PREADY high). A write
  changes only the bytes whose PSTRB bit is set. CTRL.init_start,
  COMMIT and SWITCH_CTRL.start act only when byte 0 is written, and the
  valid and overflow bits of ECC_ERR_INFO and REF_ERR clear only when
  byte 3 is written.
* CTRL.init_start has no effect while STATUS.init_busy is set or after
  STATUS.init_done. A write of CTRL.ecc_enable after init_done is ignored,
  and the bit reads zero in the single-channel build.
* A write of 1 to SWITCH_CTRL.start starts a frequency switch or is
  refused, as the Frequency switch section says. A refused start sets
  SWITCH_STATUS.error, STATUS.switch_error and IRQ_STATUS.switch_error.
* SWITCH_STATUS.error and STATUS.switch_error stay set until reset.
* A write to the microcode store or MRW tables counts as made while the
  engine is busy if a routine runs in either access cycle (PREADY low or
  PREADY high). A routine requested in the cycle with PREADY high of an
  accepted write starts one cycle later and sees the new word.
* SWITCH_STATUS.cost is loaded when a switch ends and holds until the next
  one ends, so every read with SWITCH_STATUS.busy clear returns the cost of
  the last switch.
* Every shadowed register is listed as S below: the QoS registers, SCHED0
  and SCHED1 (watermarks, idle close, age caps), REF0 and REF1, PWR0 and
  PWR1, ECC_CTRL, ECC_SCRUB0 and ECC_SCRUB1. SWITCH_CTRL is not shadowed.

Interrupts
~~~~~~~~~~

IRQ_STATUS bits are set by the events below and cleared by writing 1. An
event wins over a W1C of the same bit in the same cycle. ``irq`` is the OR
of the IRQ_STATUS bits whose IRQ_ENABLE bit is set, registered, so it
follows both registers one cycle later. A bit that is set while its enable
is low raises ``irq`` one cycle after the enable is written.

===  ================  ==============================================
bit  name              set by
===  ================  ==============================================
0    init_done         STATUS.init_done rising
1    train_timeout     a training step that times out (once a step)
2    ecc_corrected     every cycle with a corrected word
3    ecc_uncorrected   every cycle with an uncorrectable word
4    switch_done       a frequency switch ending
5    switch_error      a refused SWITCH_CTRL.start
6    ref_overrun       every cycle with a refresh overrun
===  ================  ==============================================

ECC error log
~~~~~~~~~~~~~

ECC_ERR_ADDR and ECC_ERR_INFO hold one uncorrectable word in DRAM
coordinates. The rule for which word is kept:

* The first word is logged and ERR_INFO.valid is set. The entry then holds
  until software writes 1 to ERR_INFO.valid.
* When several channels log in one cycle, the lowest channel is kept.
* Every word that is not kept sets ERR_INFO.overflow, which is cleared by
  writing 1 to it. Such words still count in CNT_ECC_UNCORR.
* A word logged in the cycle of the clear of valid is kept, because an
  event wins over a W1C.

Refresh error log
~~~~~~~~~~~~~~~~~

REF_ERR holds the channel and rank of one refresh overrun. It follows the
rules of the ECC error log:

* The first overrun is logged and REF_ERR.valid is set. The entry then
  holds until software writes 1 to REF_ERR.valid. The rank and channel
  fields keep the last logged overrun after that clear.
* When several ranks overrun in one cycle, the lowest channel is kept, and
  within it the lowest rank.
* Every overrun that is not kept sets REF_ERR.overflow, which is cleared by
  writing 1 to it. Such overruns still count in CNT_REF_OVERRUN.
* An overrun in the cycle of a clear of valid is kept, and one in the cycle
  of a clear of overflow that is not kept leaves overflow set, because an
  event wins over a W1C.

Counters
~~~~~~~~

Every counter is 32 bits, counts the events of all channels together,
wraps at 2^32 and clears at reset. The counters are read-only. Counter n
sits at 0x400 + 4n, and counters 0 to 5 can also be read at their first
offsets (0x0C0 to 0x0D4). A read returns the count as of its first access
cycle (the cycle with PREADY low). That count holds every event up to two
cycles before that cycle, and none later. Offsets of the block that the
table does not list end with PSLVERR.

Commands are counted in the cycle they are on the PHY. Refresh, PDE and
SRE commands are taken from slot 0, which carries every row command, and
RD and WR from slot 1. An MRR is not counted as a read. Read and write
lines per port are counted at the arbiter grant, so each line of a burst
counts once. Lines with a decode error are not granted and not counted.

===  ==================  ===============================================
n    name                event
===  ==================  ===============================================
0    CNT_RD              RD command issued
1    CNT_WR              WR command issued
2    CNT_REF             REFAB, REFPB or REFP2B command issued
3    CNT_ECC_CORR        corrected word (up to four a cycle per channel)
4    CNT_ECC_UNCORR      uncorrectable word
5    CNT_DECERR          line ended with DECERR
6    CNT_REFAB           REFAB command
7    CNT_REFPB           REFPB command
8    CNT_REFP2B          REFP2B command
9    CNT_REF_POSTPONED   refresh interval elapsed while the rank already
                         owed at least one refresh, one per rank
10   CNT_REF_PULLIN      refresh issued with a debt of zero or below
11   CNT_PDE             PDE command
12   CNT_SRE             SRE command
13   CNT_SWITCH_DONE     frequency switch ended
14   CNT_SWITCH_REFUSED  SWITCH_CTRL.start refused
15   CNT_TRAIN_TIMEOUT   training step timed out
16   CNT_ECC_POISON      write line written poisoned
17   CNT_SCRUB_CORR      scrub write-back of corrected data kept
18   CNT_SCRUB_DROP      scrub write-back dropped
19   CNT_REF_OVERRUN     refresh interval elapsed while the rank's debt
                         was already at saturation (+31), one per rank
24   CNT_PORT_RD(p)      read line granted to port p, at 24 + 2p
25   CNT_PORT_WR(p)      write line granted to port p, at 25 + 2p
===  ==================  ===============================================

Register map
~~~~~~~~~~~~

=======  ==============  ====  ===========================================
offset   name            acc   fields
=======  ==============  ====  ===========================================
0x000    ID              RO    0x4B4D4301
0x004    CTRL            RW    0 init_start (write 1, reads 0), 1
                               ecc_enable (writable before initialization)
0x008    STATUS          RO    0 init_done, 1 init_busy, 2 init_error, 4
                               timing_sel (active set), 8 switch_busy, 9
                               switch_error
0x00C    COMMIT          WO    0 apply every shadow
0x010    IRQ_STATUS      W1C   0 init_done, 1 train_timeout, 2
                               ecc_corrected, 3 ecc_uncorrected, 4
                               switch_done, 5 switch_error, 6 ref_overrun
0x014    IRQ_ENABLE      RW    same bits as IRQ_STATUS
0x018    MRR_RESULT      RO    7:0 channel 0, 15:8 channel 1, last
                               microcode MRR
0x01C    UC_ENTRY        RW    5:0 init, 13:8 switch pre, 21:16 switch post,
                               29:24 periodic training
0x020    TRAIN_TIMEOUT   RW    23:0 cycles a training step may take
0x040    MAP0            RW    5:0 channel, 13:8 rank, 21:16 bank group 0,
                               29:24 bank group 1 positions
0x044    MAP1            RW    5:0 bank 0, 13:8 bank 1, 21:16 row, 29:24
                               line column positions
0x048    MAP2            RW    4:0 row_bits, 13:8 cap_log2
0x04C    MAP3..MAP7      RW    hash masks over address bits 39:8 for
         (+4 each)             channel, bank group 0, bank group 1, bank 0
                               and bank 1, in that order
0x060    QOS_CTRL(p)     S     at 0x060 + 8p. 3:0 hi_min, 7:4 mid_min,
                               15:8 age_limit, 17:16 mode, 20 urgent_en
0x064    QOS_RATE(p)     S     at 0x064 + 8p. 11:0 rate, 27:16 burst
0x080    SCHED0          S     5:0 wm_high, 13:8 wm_low, 31:16 idle_close
0x084    SCHED1          S     15:0 rd_age_cap, 31:16 wr_age_cap
0x088    REF0            S     0 enable, 7:4 postpone P, 11:8 pull-in L,
                               12 mr4_enable
0x08C    REF1            S     31:0 MR4 poll interval in cycles
0x090    PWR0            S     15:0 pd_idle, 31:16 sr_idle (cycles)
0x094    PWR1            S     0 pd_enable, 1 sr_enable, 2 sw_sr_request
0x098    SWITCH_CTRL     RW    0 start (write 1, reads 0)
0x09C    SWITCH_STATUS   RO    0 busy, 1 error, 31:16 cost of the last
                               switch in cycles
0x0A0    ECC_CTRL        S     0 scrub_enable, 31:8 scrub interval
0x0A4    ECC_ERR_ADDR    RO    logged word: 4:0 line column, 22:5 row,
                               26:23 bank, 27 rank
0x0A8    ECC_ERR_INFO    W1C   31 valid, 30 overflow (both W1C), 9:8
                               kind (0 read, 1 read-modify-write, 2
                               scrub), 6:4 word in the line, 1:0 channel
0x0AC    ECC_SCRUB0      S     17:0 first row of the scrub range
0x0B0    ECC_SCRUB1      S     17:0 last row of the scrub range
0x0B4    REF_ERR         W1C   31 valid, 30 overflow (both W1C), 4 rank,
                               1:0 channel of the logged refresh overrun
0x0C0    CNT_RD..        RO    counters 0 to 5, at 0x0C0 + 4n
         CNT_DECERR
0x100    TSET0(w)        RW    timing set 0, word w at 0x100 + 4w
0x140    TSET1(w)        RW    timing set 1, word w at 0x140 + 4w
0x200    UCODE(i)        RW    microcode word i at 0x200 + 4i, 64 words
0x300    MRWTBL0(i)      RW    MRW table of point 0, 32 entries
0x380    MRWTBL1(i)      RW    MRW table of point 1, 32 entries
0x400    CNT(n)          RO    counter n at 0x400 + 4n
=======  ==============  ====  ===========================================

QoS
~~~

A request's class is high when AxQOS is at least hi_min, middle when it is
at least mid_min and low otherwise. Within a channel the arbiter grants the
highest class first, urgent requests (urgent_en set and the sideband high)
above all, and round robin among equals. A request that has waited
age_limit cycles at its FIFO head is raised one class (0 disables aging).

Each port has a token bucket shared by both channels. It gains rate / 1024
lines a cycle up to burst lines, and every granted line costs one line of
tokens (two grants of one port in one cycle cost two). With an empty bucket,
mode demote grants the port's requests at low class only, mode throttle
grants them not at all, and mode off ignores the bucket.

Scheduler settings
~~~~~~~~~~~~~~~~~~

wm_high and wm_low are write queue occupancies that switch the column
direction to writes and back. rd_age_cap and wr_age_cap are the cycles a
queued request may wait before it is capped (0 disables the cap).
idle_close is the number of cycles a bank may stay open with no queued
request for it before it is precharged (0 keeps pages open).

A capped request goes ahead of every request of its queue that is not
capped. When both queues hold capped requests that are ready, the queue
whose oldest one was capped first takes the column direction and wins the
row and column picks between the queues. A request of a queue with a cap C
other than 0 is therefore placed on the PHY at most

``W = C + 33 + 96 * E + ceil(I / 2)``

cycles after it was queued. The oldest capped request that is ready is
placed within one entry time E, and at most 95 other requests of the 64
read and 32 write entries of a channel can be capped ahead of it. 33
cycles cover the tick of the age counters. E is the time one entry needs
to close the row of its bank, open its own row and place its column
command, in cycles:

``E = ceil((Tclose + Topen + Tcol) / 2) + 8``

* ``Tclose = max(tRAS, tRTP, 2 * WL + 4 + tWR) + tRPab``
* ``Topen = max(tRC, tRRD, tFAW, tpbR2act) + tRCD``
* ``Tcol = max(tCCD_L, tCCD_R, tRTW, 2 * WL + 4 + tWTR_L)``

The terms are in ticks from the timing set in force, with WL in cycles and
4 ticks for the two data cycles of a line. The write data term stays
although tWR and tWTR_L already include it, so the bound is loose by that
much after a write. The 8 cycles are the lookup and
pick of the three commands and the two cycles the order of the queues
takes to reach the picks. I counts the ticks of the commands that are not
requests and that are placed while the request waits after its cap, and
two ticks for every cycle of traffic hold then:

=================  ========================
command            ticks added to I
=================  ========================
REFab              Tcol + tRFCab
REFpb, REFp2b      Tcol + tRFCpb
PREA               Tcol + tRPab
MRR                2 * Tcol + tMRR
MRW                Tcol + tMRW
PDE, PDX           Tcol + tCKE + tXP
SRE, SRX           Tcol + tSR + tXSR
=================  ========================

A request that waits for a request of the other queue (its ready bit is
low) counts from the cycle it becomes ready instead of its queue cycle.
With a cap of 0 the requests of that queue are never capped, and no bound
holds for them. They wait for as long as row hits of their own queue and
capped or pressing requests of the other queue keep coming.

A row hit that is not ready never keeps its row open against a ready miss
of the same bank, and the column direction leaves a queue with no ready
request as soon as the other queue has one. Every ready request can
therefore be placed once its timing allows, and with no new requests the
queues drain whatever the caps and watermarks. This includes a partial
write that waits for its own read-modify-write read while other writes
hold the direction.

Timing set
~~~~~~~~~~

Both sets have this layout. Values are in ticks unless a unit is given.
Before initialization both sets are writable. After it, only the inactive
set (not STATUS.timing_sel) is writable.

====  ==========  =========  ==========  =========
word  bits        field      bits        field
====  ==========  =========  ==========  =========
0     7:0         tRCD       15:8        tRPpb
0     23:16       tRPab      31:24       tRAS
1     7:0         tRC        15:8        tRRD
1     23:16       tFAW       31:24       tRTP
2     7:0         tCCD_S     15:8        tCCD_L
2     23:16       tWTR_S     31:24       tWTR_L
3     7:0         tWR        15:8        tRTW
3     23:16       tCCD_R     31:24       tMRD
4     7:0         tMRW       15:8        tMRR
4     23:16       tXP        31:24       tCKE
5     11:0        tRFCab     27:16       tRFCpb
6     11:0        tXSR       27:16       tSR
7     7:0         tpbR2pbR   15:8        tpbR2act
7     23:16       WL cycles  31:24       RL cycles
8     15:0        tREFI      31:16       tREFIpb
9     15:0        tREFIp2b   17:16       granularity
10    1:0         point
====  ==========  =========  ==========  =========

A write of word 7 whose WL field is written with a value outside 2 to 63
ends with PSLVERR and has no effect, so the WL of either set is always in
that range once programmed.

Granularity is 0 for all-bank, 1 for per-bank and 2 for per-2-bank
refresh. The point is the operating point whose MRW table the set uses and
that a frequency switch to this set requests from the PHY. Words 11 to 15
are reserved.

Microcode
---------

The engine runs 32-bit instructions from the 64-word store, starting at an
entry of UC_ENTRY. The opcode is in bits 31:28. Initialization starts when
CTRL.init_start is written. Commands go to every channel of the routine and
to the ranks of the rank mask (bits 25:24), one rank after the other.
Initialization and the switch routines run on every channel, and the
periodic training routine only on the channels being trained. The engine
waits until each command has been issued before it goes on.

======  =======  ===============================================
opcode  name     fields
======  =======  ===============================================
0       END      ends the routine
1       WAIT     23:0 cycles
2       RESET    0 level of ``dram_reset_n``
3       MRWTBL   4:0 first entry, 13:8 count, table of the set's point
4       MRWIMM   25:24 rank mask, 15:8 address, 7:0 data
5       MRR      25:24 rank mask, 15:8 address, result to MRR_RESULT
6       TRAIN    3:0 step code, waits for the acknowledge
7       WAITPHY  waits until ``ready`` of every channel is high
8       CALL     5:0 target, one level of return
9       RET      returns after the CALL
10      CMD      25:24 rank mask, 3:0 command (PREA, REFAB, SRE, SRX,
                 PDE, PDX)
======  =======  ===============================================

An MRW table entry is 31 valid, 25:24 rank mask, 15:8 address and 7:0
data. An entry without valid is skipped and costs one cycle. The entry index
wraps at 32, and the table is chosen by bit 0 of the point. WAIT n takes n
cycles, and at least one. Opcodes 11 to 15 and CMD codes other than those
listed take one cycle and issue nothing. MRR waits for the data of every
channel. With both ranks in its mask, MRR_RESULT holds rank 1's value. A training step that is not
acknowledged by every channel within TRAIN_TIMEOUT cycles of the rise of
``train_req`` sets init_error and IRQ_STATUS.train_timeout once and leaves
the engine waiting. Each channel's ``train_req`` drops in the cycle after its
own acknowledge.

The power commands of CMD (PDE, PDX, SRE and SRX) are placed once each, as
written, and go through the maintenance path like every other command, so
the scheduler holds each until its timing allows. kmc_pwr places no
command of its own on a channel while a routine runs there, which covers
the time from reset until STATUS.init_done and every routine of a training
job or a switch. A rank that a routine puts in power-down or self-refresh
therefore stays there until the routine ends, unless the routine takes it
out itself. After that, kmc_pwr
treats it like any other rank. It stays in its state while the rules of
Power-down and self-refresh would keep it there, and otherwise kmc_pwr
wakes it with PDX or SRX. After the switch pre routine, the SRE step
takes a rank in power-down out with PDX and then places SRE, and a rank
already in self-refresh stays there. A routine must take a rank out
before it sends the rank any command that is not legal in that state.

Power-down and self-refresh
---------------------------

Every rank of every channel is awake, in precharge power-down or in
self-refresh, and kmc_pwr moves each rank on its own once initialization
has ended. Its commands go through the channel's maintenance path, so they
obey every timing relation above.

A rank is idle in a cycle when no request for it is queued in its channel
and no AXI port has ARVALID or AWVALID high. That port signal is the wake
hint, taken before the address is decoded. The idle count of a rank is the
number of idle cycles in a row before the current one. PWR0 and PWR1 are
shadowed, so new values apply from the COMMIT.

Power-down is entered when every condition below holds:

* PWR1.pd_enable is set and the idle count has reached PWR0.pd_idle (a
  value of 0 acts as 1),
* the rank owes no refresh (debt zero or below),
* no MR4 poll of the rank is waiting.

Once the rank is also ready for a PREA (no tRFCab, tXP or tXSR running
and every open bank free to close), the controller holds the traffic of
the channel, so that no ACT, RD or WR of either rank is picked, and waits
until no read or write data of
the channel is in flight on the PHY, counting a RD or WR picked before the
hold that is not yet on the PHY. It then places PREA and PDE to the rank
and releases the hold once the PDE is taken. PREA is placed even when
every bank is closed. A rank therefore never leaves the data bus in the
middle of a burst.

Neither PREA nor PDE is placed while a refresh of the rank could turn
urgent before the PDE is on the PHY, so in the cycle a PDE is on the PHY
and in the cycle before, no refresh of its rank is urgent, unless a COMMIT
that makes a refresh of the rank urgent takes effect in the last two cycles
before the PDE is on the PHY. That refresh is paid after PDX. If the goal of
the rank changes, or its refresh could turn urgent, by the time the PREA
is taken, or a refresh of the rank falls due while the PDE waits, the
entry stops there and the rank stays awake with its banks closed.

PDX is placed as soon as tCKE allows once any of these holds: a request for
the rank is queued, the wake hint is high, the rank owes a refresh, an MR4
poll of the rank is waiting, pd_enable is clear, a COMMIT raises pd_idle
above the idle count, the rank is to enter self-refresh, or training or a
frequency switch starts. The wake hint starts the exit while the request is
still on its way to the command queue. When the hint finds the rank in
power-down, PDX is on the PHY in the later of the third cycle after the
rise of the hint and the first cycle that tCKE allows, provided the
scheduler takes it as soon as its timing allows and no other command of
kmc_pwr is waiting on the channel. A command to the other rank that is
waiting first adds its own wait, and the unit testbench measures at most 10
cycles in all. When the hint finds a PDE of the rank in flight, the PDE is
placed and PDX is on the PHY in the later of the third cycle after the PDE
and the first cycle that its tCKE allows. A refresh that falls due in
power-down takes the rank out, is served, and the idle count lets the rank
enter again.

Self-refresh is entered when the rank owes no refresh, no request for it is
queued, and either PWR1.sw_sr_request is set or PWR1.sr_enable is set and
the idle count has reached PWR0.sr_idle (0 acts as 1). A rank in
power-down leaves it with PDX first. The controller then holds the channel
and places PREA and SRE in the same way, with the same wait for data and
refresh.

SRX is placed as soon as tSR allows once any of these holds: a request for
the rank is queued, the wake hint is high while sw_sr_request is clear,
sr_enable and sw_sr_request are both clear, a COMMIT raises sr_idle above
the idle count while sw_sr_request is clear, training or a frequency
switch starts, or initialization starts again. Owed refresh does not end
self-refresh, it only holds off entry. Commands to the rank follow tXSR
later. While sw_sr_request
stays set, a rank that left self-refresh for traffic enters it again as
soon as no request for it is queued and it owes no refresh.

From power-down a read waits for tXP after the PDX, and from self-refresh
for tSR and tXSR.

Power-down and self-refresh are reached within a bound once traffic stops.
The count starts in the cycle after the last ACT, RD or WR of the channel
is on its PHY, with every port quiet: no ARVALID, AWVALID or WVALID, and
every accepted request answered. Any ACT, RD or WR, or a port that stops
being quiet, starts it again, and so does a change of PWR0, PWR1 or REF0.
With P the postponement limit of REF0 and the timing set in force, every
rank of the channel must then be in power-down or self-refresh, when
pd_enable is set, within

``B_pd = max(pd_idle, 1) + S`` cycles,

and in self-refresh, when sr_enable or sw_sr_request is set, within

``B_sr = max(sr_idle, 1) + S`` cycles, where

``S = WL + 2 + (P + 1) * ceil(max(tRFCab, tpbR2pbR) / 2) + ceil((tWR + tRPab + tMRR + tCKE + tXP + tXSR) / 2) + 64``.

The terms are, in order: the last write data and its recovery, up to P + 1
refreshes owed at the postponement limit, the waits of PREA, MRR, PDE, PDX
and SRX on the way, and 64 cycles for the command pipeline and the
arbitration between the ranks of a channel. Values in ticks are rounded up
to cycles. Of the 64 cycles, kmc_pwr_channel itself may take 14 beyond the
idle time, counted from the last cycle in which the awake rank was not
ready for a PREA and not counting cycles in which its command waits for
the scheduler. That share is proved at unit level with two ranks, for idle
times up to 3 cycles (power-down) and 6 cycles (self-refresh). The whole
bound is checked in simulation by the testbench.

Periodic training
-----------------

A PHY asks for periodic training by raising ``train_phy_req``. When no
training job and no frequency switch is running, the controller starts a
training job for every channel whose ``train_phy_req`` is high in that
cycle. Each channel of the job goes through these steps:

#. Hold. The scheduler stops issuing traffic commands, as in a switch.
   Ranks in power-down or self-refresh are taken out. Urgent refresh is
   still served while the channel is held, the routine included.
#. The read and write data of issued commands are drained.
#. PREA to every rank. Once its PREA is on the PHY, a rank that owes
   refresh (debt above zero) or has urgent refresh waiting gets REFAB, one
   after another, until its debt is zero or below and none of its refresh
   is urgent. The PREA of a rank whose refresh is urgent when the step
   starts waits until its rotation has served that refresh.
#. The periodic training routine (UC_ENTRY bits 29:24) runs on the channels
   of the job. Its commands and ``train_req`` go to those channels only, and
   its TRAIN steps wait for their acknowledges alone.
#. Traffic resumes in the cycle after the microcode engine turns idle
   (STATUS.init_busy low).

Channels outside the job keep their traffic and power states. A channel
that asks while a job runs is trained by the next job. The routine must
contain a TRAIN step, because ``train_phy_req`` stays high until the next
training acknowledge and would start a new job at once. A training
acknowledge later than TRAIN_TIMEOUT sets init_error and
IRQ_STATUS.train_timeout once, and the channel stays held until the
acknowledge arrives.

Frequency switch
----------------

A switch is started by a write of 1 to SWITCH_CTRL.start. It moves every
channel to the timing set that is inactive at that time and to that set's
operating point. The channels switch in lockstep, because the controller
clock follows the DRAM clock. The sequence is:

#. Hold. The schedulers stop issuing ACT, RD and WR and the precharges of
   row misses and idle close. The command queues keep accepting until they
   are full, and AXI then sees backpressure. Nothing is dropped. Urgent
   refresh is still served until the rank's SRE.
#. Wake and drain. Ranks in power-down get PDX and ranks in self-refresh
   get SRX. A rank already leaving either state finishes its exit, tXP or
   tXSR included. The read and write data of every issued command are
   drained.
#. PREA to every rank. Once its PREA is on the PHY, a rank with urgent
   refresh waiting (debt at P or above, or its rotation target at the age
   limit) gets REFAB, one after another, until none of its refresh is
   urgent. A per-bank or per-2-bank refresh that was requested before the
   PREA can still issue between the PREA and the first REFAB. The PREA of
   a rank whose refresh is urgent when the step starts waits until its
   rotation has served that refresh.
#. The switch pre routine (UC_ENTRY bits 13:8) runs on every channel, with
   every rank awake and the old timing set in force. MRWTBL in it uses the
   table of the target point.
#. SRE to every rank, each once no urgent refresh of the rank is waiting.
   An SRE is placed only while the rank can take it at once, and only if
   no refresh of the rank can turn urgent before it is on the PHY, so in
   the cycle an SRE is on the PHY and in the cycle before, no refresh of
   its rank is urgent, unless a COMMIT that makes a refresh of the rank
   urgent takes effect in the last two cycles before the SRE is on the
   PHY. That refresh is paid after SRX. A rank that the pre routine left in power-down gets
   PDX first, and one it left in self-refresh stays there. Refresh debt
   and ages stand still from SRE.
#. ``freq_req`` with the target point on every channel, each held until
   that channel's ``freq_ack``.
#. The timing sets swap once every timing counter has run out and every
   relation also meets the new set (STATUS.timing_sel changes).
#. SRX to every rank, then tXSR of the new set.
#. The switch post routine (UC_ENTRY bits 21:16) runs on every channel.
#. Traffic resumes with every bank closed.

The pre routine runs before SRE because MRW is not legal in self-refresh.
The cost of a switch is the number of cycles from the cycle in which the
SWITCH_CTRL write completes (PREADY high) to the cycle in which the first
ACT, RD or WR after the resume is on the PHY of any channel (the difference
of the two cycle numbers), less two waits that the controller does not
control:

* the cycles from the rise of ``freq_req`` to the last channel's
  ``freq_ack``, both included,
* tXSR of the new set, rounded up to whole cycles.

If no request is queued in any channel when traffic resumes, the count ends
in that cycle. The cost is reported in SWITCH_STATUS bits 31:16, saturating
at 65535, and IRQ_STATUS.switch_done is set once the count has ended.
STATUS.switch_busy and SWITCH_STATUS.busy are set from the accepted write
until the count ends. The design target is a cost of at most 600 cycles.

A start written while a switch is busy, or before initialization has ended,
is refused. A start written while a training job runs is accepted and waits
for the job to end, and that wait counts in the cost. Training asked for
during a switch waits until the switch has ended. Software must not write
the inactive timing set while a switch is busy.

Inline ECC
----------

With ECC present and CTRL.ecc_enable set, SEC-DED (72,64) protects every
64-bit word. CTRL.ecc_enable is writable only before initialization ends,
so the mode never changes under traffic.

Code
~~~~

A word ``d[63:0]`` has a check byte ``c[7:0]``. Column ``j`` of the data
part of the parity-check matrix is an 8-bit value ``h[j]``: the 56 values
with exactly three bits set, in ascending order, are ``h[0]`` to
``h[55]``, and the 8 smallest values with five bits set, in ascending
order, are ``h[56]`` to ``h[63]`` (0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E,
0x4F, 0x57). Check bit ``k`` is the XOR of every ``d[j]`` whose ``h[j]``
has bit ``k`` set, and the column of check bit ``k`` is ``1 << k``.

The decoder forms the syndrome, the stored check byte XOR the check byte
of the stored data:

* 0: the word is clean.
* equal to ``h[j]``: data bit ``j`` is flipped and is corrected.
* one bit set: a check bit is flipped, the data is good, and the word
  counts as corrected.
* any other value: the word is uncorrectable.

A poisoned word is written with the check byte of its data with bits 1:0
inverted, so it always reads back with syndrome 0x03 (uncorrectable).

Layout
~~~~~~

Each 2 KB row holds 28 data lines in line columns 0 to 27, and line
columns 28 to 31 hold their check bytes. Word ``w`` (0 to 7) of a line is
bytes ``8w`` to ``8w + 7``, little-endian, so beat 0 carries words 0 to 3
and beat 1 words 4 to 7. The check byte of word ``w`` of line column ``c``
is byte ``8 x (c mod 8) + w`` of line column ``28 + c / 8`` of the same
row. Addresses that map to line columns 28 to 31 are holes and end with
DECERR.

Check-byte cache
~~~~~~~~~~~~~~~~

Each channel caches 32 check-byte lines, fully associative, with a valid
and a dirty bit per check byte.

* A read whose eight check bytes are not all valid inserts a check-byte
  line read (a fill) in the same cycle on a reserved read entry, unless a
  fill of that cache entry is already queued or picked. A read that finds
  a queued fill waits for it and is not picked before it. A read that
  finds a picked fill neither waits nor inserts one, because that fill
  returns before its data. A fill writes only bytes that are still
  invalid.
* A write takes a cache entry at insert without a fill. When it issues,
  the check bytes of its whole words enter the cache, valid and dirty,
  once every read issued before it has read its check bytes, and before
  any read issued after it does.
* A dirty entry that no queued request uses is written back at once, so
  the write-back usually finds the row of its data writes still open. Up
  to four write-backs per channel are between their start and the read of
  their check bytes from the cache, and any number can wait in the write
  queue. The write-back is a write of the check-byte line with a byte mask
  of the dirty bytes only. It shares the write queue with port writes and
  is scheduled like them, by the watermarks, row hits and age caps.
* Fills and write-backs of one check-byte line reach the DRAM in the order
  they were made.
* An entry is taken for another line only when it is clean, its last
  write-back has read its check bytes, and no queued, issued or deferred
  request uses it. Clean entries that nothing uses are the only ones
  taken, and dirty ones wait for their write-back. ``rd_free`` and
  ``wr_free`` read zero, and the arbiter grants nothing on that channel,
  while fewer than 4 entries can be taken, while the internal request
  queue of fills and write-backs holds more than 4 of its 8 requests, or
  while 2 or more of the 4 places of the read-modify-write queue are
  taken. The two queue conditions act one cycle late.

The decode adds two cycles to the read return: PHY read data reaches the R
beat in 6 cycles instead of 4. The write-back of check bytes and the
fills count as busy cycles of the data bus.

With ECC enabled the PHY must return the data of two RDs no closer
together than the RDs were issued, as a fixed read latency does. The
cache takes one deferred write update a cycle between the reads around it,
and the bound checker of the datapath reports an update that would be
late.

Read errors
~~~~~~~~~~~

A corrected word returns the corrected data with OKAY and counts in
CNT_ECC_CORR. A beat with an uncorrectable word returns SLVERR, the word
counts in CNT_ECC_UNCORR, and the first uncorrectable word of the beat is
logged in ECC_ERR_ADDR and ECC_ERR_INFO and sets
IRQ_STATUS.ecc_uncorrected. A beat forwarded from a write slot with a
poisoned word in that beat returns SLVERR.

Partial writes
~~~~~~~~~~~~~~

A write with a partly written 64-bit word reads its line under its own
write entry (a read-modify-write read), corrects it, completes every word
it writes in part with the read data in the write buffer, and only then
may issue. Words it does not write at all stay unwritten, with their check
bytes unchanged. Its B is sent once the merge is done. A word written in
part whose read was uncorrectable is poisoned and written with inverted
check bits, and that write's B is SLVERR. A word the write covers in full
is encoded clean. Uncorrectable words of these reads are counted and logged
with kind 1. The ordering section gives the rules of merges meeting a
read-modify-write.

Scrubber
~~~~~~~~

With ECC enabled and ECC_CTRL.scrub_enable set, each channel reads every
data line of the rows ECC_SCRUB0 to ECC_SCRUB1 in turn and writes corrected
data back, from STATUS.init_done on. All three registers are shadowed and take effect on COMMIT.

We visit the lines in this order:

* line column 0 to 27 (check-byte columns are never scrubbed),
* then bank 0 to 15,
* then rank 0 and 1,
* then row ECC_SCRUB0 to ECC_SCRUB1, after which the scrubber starts again
  at ECC_SCRUB0.

A last row below the first row scrubs the first row alone. If the line
pointer is outside the row range when a scrub starts (after reset, or
after a COMMIT that moved the range), it restarts at rank 0, bank 0,
column 0 of the first row.

One scrub is in flight per channel. A scrub starts once ECC_CTRL 31:8
cycles have passed since the previous one started and the previous one has
finished, so the interval is the least number of cycles between the starts
of two scrubs of a channel (0 gives back-to-back scrubs). Two scrub reads
on the bus can be closer than the interval when the earlier one waited in
the queue. Clearing scrub_enable
stops new scrubs, and a scrub already started runs to its end.

Each scrub costs one RD on the data bus, plus a check-byte fill when its
check bytes are not in the cache. It puts a WR on the bus only when it
writes corrected data back. A clean line and a dropped write-back issue no
command at all. Scrub requests use the entries reserved for kmc_ecc and
are never counted by the arbiter, so they only compete with port traffic
for the scheduler.

The scrub read shares the read-modify-write path of partial writes, which
holds at most four read-modify-write reads per channel between their
queueing and their merge. A scrub read that is ready goes ahead of every
partial write whose read is not yet queued, so it waits for at most one of
the four reads already in flight to merge, however many partial writes
arrive. Under a continuous stream of partial writes the scrubber therefore
keeps its pace, less the time those merges take.

The pace is bounded in partial-write reads. While the ports send a channel
writes only, with the scrub interval I, a read age cap C of at least one
cycle (SCHED1.rd_age_cap) and the timing set in force, at most

``N = 16 + ceil(I / 2) + ceil(C / 2) + ceil((tRAS + tRPpb + tRCD) / 4)``

partial-write RDs are placed on a channel between two of its scrub RDs. The
16 count each of the four read-modify-write places four times: the reads in
flight with the earlier scrub read, those that take a place while its data
returns and merges, those that take a place while the next scrub waits for
a cycle without a grant to look up its line, and those in flight when the
next scrub read becomes ready. A write grant holds the channel for two
cycles, so a lookup waits at most one cycle when no reads are granted. The
other terms are waits turned into RDs at one RD every two cycles, the most
the data bus carries. They are the interval, the age cap after which the
queued scrub read stops row hits to its bank and wins the row pick, and the
close and reopen of that bank. With C = 0 a scrub read can wait behind row
hits to its bank without end, so no bound holds then.

The outcome of a scrub depends on what its read found:

=================================  ==============================  ==================
read of the line                   write-back                      counted in
=================================  ==============================  ==================
every word clean                   none, no WR is issued           none
corrected words, no uncorrectable  the whole corrected line with   CNT_SCRUB_CORR
word, no later write of the line   new check bytes
corrected words, and a write of    dropped, no WR is issued        CNT_SCRUB_DROP
the line inserted after the
scrub read
an uncorrectable word              dropped, no WR is issued        CNT_SCRUB_DROP
=================================  ==============================  ==================

Corrected and uncorrectable words of scrub reads count in CNT_ECC_CORR and
CNT_ECC_UNCORR like those of port reads.
Each beat with an uncorrectable word logs its first one in ECC_ERR_ADDR and
ECC_ERR_INFO with kind 2 and sets IRQ_STATUS.ecc_uncorrected. A dropped or
clean write-back leaves the line and its check bytes as they are, so an
uncorrectable word stays uncorrectable and is found again on the next
pass.

Resets
------

A reset clears every control state, queue, counter and register, and loses
DRAM contents, because ``dram_reset_n`` is driven low again. A reset in
mid-traffic drops every outstanding transaction without a response. While
``rst_n`` is low no ready output is high. In the first cycle after reset
ends the APB port accepts a transfer. The AXI ports stay not ready until
software has configured the block and initialization has ended.
