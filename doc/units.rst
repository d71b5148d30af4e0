Kamancheh-DMC units and internal interfaces
===========================================

This note gives the cycle rules between the units. The ports themselves are
in ``rtl/kmc_top.v``, ``rtl/kmc_channel.v`` and their submodules, and widths
and field layouts in ``rtl/kmc_defs.vh``. Bank vectors are indexed ``rank * 16 + bank``, queue
vectors by entry, and flat buses put element ``i`` in field ``i``.

The fields of a bus that has a valid carry meaning only in cycles with that
valid high, and may hold any value otherwise. The store address and data from
kmc_csr to kmc_init are used only with ``store_wr_valid`` or in the cycles of
an APB access. kmc_init registers its store read, so ``store_rd_data`` holds
the word addressed in the cycle before. kmc_csr therefore presents the
address from the APB bus in the setup cycle and from its own register after
it.

Pipeline of a read in an idle controller
----------------------------------------

=====  ==========================================  ============
edge   register                                    unit
=====  ==========================================  ============
0      AR accepted into the split                  kmc_axi_port
1      mapped first line in the channel FIFO head  kmc_axi_port
2      grant register                              kmc_arb
3      CAM entry written, row-hit bit set          kmc_cmdq
4      pick register (ACT)                         kmc_sched
5      PHY slot register                           kmc_bank
=====  ==========================================  ============

Edge 0 ends the cycle of the AR handshake, and the ACT is on the PHY in the
cycle after edge 5, so the two cycle numbers differ by 6. The split has no
register after it. The run of the first line goes through kmc_map into the
channel FIFO in the cycle after the handshake.

Read return: PHY data registered in kmc_dp (1), return register of kmc_dp
(2), ROB write and slot ready register (3), RAM read with stage 1 driving
R valid (4).

Port to arbiter
---------------

Each port has one read and one write request FIFO per channel. A FIFO
presents its head on ``rdreq_valid``/``rdreq_data`` (or ``wrreq_*``) from a
register. ``*_ready`` is the arbiter's combinational grant, and the head
leaves the FIFO at the end of the cycle in which valid and ready are both
high (the grant cycle H). The arbiter registers the granted request, so
``grant_valid``, ``grant_port`` and ``grant_req`` show it in cycle H + 1.
The arbiter grants at most one request per channel per cycle, never writes
to one channel in consecutive cycles, and grants a read only while the
channel's ``rd_free`` minus the read grant now in its grant register is
above zero (likewise writes with ``wr_free``).

A port drives the two beats of a granted write line on ``wd_*`` of that
channel in cycles H + 2 (bytes 0 to 31) and H + 3 (bytes 32 to 63), and
keeps ``wd_valid`` low otherwise. ``wd_strb`` carries the 32 byte strobes
of the beat on ``wd_data``, so the two beats together give the line's mask.

Command queue
-------------

kmc_cmdq takes the grant register in cycle G = H + 1, compares it with
every entry and writes the new entry (or merges) at the end of G. The entry
is visible to the scheduler from G + 1. A new write entry is ready at the
earliest in G + 2, because its ready bit is formed in G + 1 from the
entry's own registers.

* ``rd_free`` and ``wr_free`` count free entries that the arbiter may use
  (reserved ECC entries excluded). In cycle t they include every insert
  whose grant register was visible before t, and every free before t.
* ``wbuf_valid``, ``wbuf_slot`` and ``wbuf_merge`` are high in cycles G + 1
  and G + 2 of a granted write, beside the port's beats, naming the write
  buffer slot (the write entry's index) and whether the beats merge into a
  queued entry. All three come from registers. In G + 1 they carry the
  merge decision of G. If the merge target shows in the column pick
  register in G + 1, the merge is lost: in G + 2 ``wbuf_lost`` is high,
  ``wbuf_merge`` is low and ``wbuf_slot`` names the new entry, and kmc_dp
  writes the first beat unmerged to that slot as well. ``wbuf_lost`` is low
  in every other cycle.
* ``merge_done_*`` from kmc_dp ends merge-pending of that slot. An entry
  with merge-pending set is not ready.
* ``wdone_*`` tells the port that a write line is done, in cycle G + 1.
* A read that hits an unissued full write of its line takes a read entry
  marked forwarding, which never becomes ready, and is sent on ``fwd_*`` in
  G + 2 from a register. ``fwd_done_*`` returns after both beats were
  sent, freeing the read entry and releasing the write entry's hold. A write entry with a hold is
  not ready and is not freed.
* A read entry is freed when its column pick is registered. A write entry
  is freed by ``wr_done_*`` from kmc_dp after its data was read for the PHY.
* ``*q_ready`` marks entries the scheduler may pick. ``*q_valid`` marks
  occupied entries. ``*q_older[i*N+j]`` is high when entry j is older than
  entry i. ``*q_hit`` is the row-hit bit, set from ``bank_open`` and
  ``bank_row`` at insert and updated by every ACT, PRE, PREA and REFAB on
  the scheduler's row pick register. ``*q_capped`` is high once the entry
  has waited its age cap. ``bank_busy`` has a bit per bank with any
  occupied entry, and an issued write stays occupied until ``wr_done``.
* Age-cap counters tick every 16 cycles, so an entry is capped between cap
  and cap + 33 cycles after its insert.
* A granted write takes a write credit in G even when it merges, and
  ``wr_free`` returns it in G + 1 once the merge is confirmed.
* A forward whose source write shows in the column pick register in G + 1
  is dropped. No ``fwd_valid`` is sent in G + 2, the hold is released in
  G + 1 and the read becomes an ordinary read behind the write. The source
  cannot be picked later than G + 1 because its hold keeps it from being
  ready from G + 1 on.
* No output of kmc_cmdq depends combinationally on the column pick
  register.
* A grant always wins over the internal insert port. ``int_ready`` is high
  only in a cycle without a grant in the grant register and with a reserved
  entry of the right kind free. Internal writes never merge and never take
  merges.
* With ``ecc_on`` high, a check-byte write-back (internal write of
  ``int_kind`` 0) takes an open write entry instead when at least 2 open
  entries are free for the arbiter in its insert cycle, and ``wr_free`` is
  one lower from the next cycle. The count is the one ``wr_free`` shows
  while ``ecc_block`` is low, and it is used even while ``ecc_block``
  forces ``wr_free`` to zero. ``int_slot`` names the entry taken, open or reserved. A
  check-byte write-back is not capped at insert, and other internal writes
  are.
* An internal write is retired when ``rmw_done_valid`` names its slot with
  ``rmw_done_poison`` high in cycle D. The entry is not valid from D + 1,
  was never ready and never issues, and no ``wr_done`` or B follows.
  ``wrq_count`` is one lower from D + 1, and ``wr_free`` one higher if the
  entry is an open one. A read or write waiting for its pick stops waiting
  in D + 1, and an insert in D does not wait for it. Its dp slot is free
  with the entry.

The arbiter forces the write bit of ``grant_req`` to the FIFO kind and
clears its urgent bit when the port's urgent_en is low. A head is aged when it has
waited the age_limit of the previous cycle, so a COMMIT reaches aging one
cycle after the other QoS fields. Token buckets are
floored at minus one line per channel.

Scheduler to bank
-----------------

kmc_sched registers one row pick and one column pick per cycle. A pick
counts as issued in the cycle it appears in the pick register. kmc_bank
places it in that same cycle and registers the PHY slots, so the command
is on the PHY one cycle later. The row pick goes to slot 0, the column pick
to slot 1, and an ACT fills both slots, so it is never paired with a column
pick.

The ready flags of kmc_bank (``act_ok``, ``pre_ok``, ``rd_ok``, ``wr_ok``,
``refpb_ok`` per bank and the rank flags) are registered. In cycle t they
account for every command placed before t and tell whether a command placed
in cycle t + 1 is legal in its slot. The pick registered at the end of t is
therefore checked against every command except the one being placed in t,
and kmc_sched masks for that one cycle:

* any pick to the bank of its previous row or column pick,
* any pick to the rank of a previous rank-wide pick (PREA, REFAB, PDE, PDX,
  SRE, SRX, MRW, MRR), and a rank-wide pick after any pick to its rank,
* ACT and REFPB or REFP2B to the rank of a previous ACT, REFPB or REFP2B,
* a column pick or an MRR after a column pick or an MRR, because an MRR
  uses the data bus like a read.

Within one cycle a column pick is never paired with an ACT or an MRR, with
a rank-wide pick to its rank, or with a PRE or refresh that covers its
bank.

A bank is precharged for a miss only when it has no ready row hit of the
current direction and no capped row hit. Hits of the other direction would
otherwise hold the page against misses of this one while the watermarks
hold the direction. A hit that is not ready could hold it against the very
request it waits for: a partial write behind its own read-modify-write read
would keep its bank open against the only ready write, while that write
keeps the direction from the read.

The column direction turns to writes when the write queue reaches wm_high
and back to reads when it falls to wm_low. A ready capped entry, a read
that waits for an older write of its line, or a write that waits for an
older read of its line (``rd_wait_wr``, ``wr_wait_rd``) turns it at once. A
partial write that waits for its own read-modify-write read does not press
for reads. It cannot hold the direction either, because it is not ready,
and a queue with no ready entry gives the direction to the other one. This matters with
rd_age_cap at 0, because the read-modify-write reads of partial writes and
scrubs are then never capped, and their writes would otherwise keep the
direction on writes that cannot issue.

When both queues hold ready capped entries, the direction goes to the
queue whose oldest ready capped entry was capped first. The same order
chooses the queue when the row picks or the column picks of both queues
are capped. kmc_sched stamps each entry with a cycle count when its capped
bit is first seen, picks the oldest ready capped entry of each queue by
the queue's age matrix, registers the two stamps and compares them in the
next cycle, so the order reaches the picks two cycles after the entries it
reflects.

kmc_bank asserts that every pick it receives is legal, and it never drops
or delays a pick.

Row pick priority is maintenance, an urgent MR4 poll, urgent refresh,
capped entries, ACT, the idle bank bypass, PRE, refresh requests that are
not urgent, MRR for MR4 polling, and idle close. A maintenance command
other than PDX and SRX waits while a refresh of its rank is urgent or
``ref_due`` of its rank is high, because MRW to MRW of a rank is shorter
than MRW to REF and a routine would otherwise keep the refresh off the rank
for as long as it runs. ``ref_due`` is still high in the cycle after a
grant, when the request is down. A poll is urgent once ``ref_mrr_req`` has been high
for 32 cycles, counted from its first cycle and restarted by every cycle
with ``ref_mrr_grant`` high. While a poll is urgent there is no column pick,
and no row pick to its rank but the MRR, maintenance and urgent refresh. ``maint_ready``, ``ref_grant`` and ``ref_mrr_grant`` are high in the
cycle the row pick register holds that command. The column tag of an MRR is
``{rank, owner}`` in its two low bits, owner 1 for kmc_ref.

Scheduler pick pipeline
-----------------------

The pick takes two cycles. In cycle t - 1 every queue entry looks up, for
its own rank and bank, the flags that kmc_bank will show in cycle t and the
cap block of the bank, and registers the result. kmc_bank gives these flags
before its flag registers:

=========  =========  ====================================================
stage      cycle      registers
=========  =========  ====================================================
lookup     t - 1      per entry: valid, rank and bank, column flag, ACT
                      flag with and without the cap block, PRE flag under
                      a cap block
pick       t          row and column pick registers, grants, direction,
                      MR4 poll wait, idle close counters, capped stamps
place      t + 1      PHY slot registers in kmc_bank
=========  =========  ====================================================

The flags are looked up from the values they take at the next edge, and
those already include the command placed in t - 1. Only the pick in the
register in cycle t is unknown to them, so the masks stay one pick deep.

=================  =========  ================================================
port               direction  meaning
=================  =========  ================================================
``act_ok_next``    bank out   value ``act_ok`` takes at the next edge, per bank
``pre_ok_next``    bank out   value ``pre_ok`` takes at the next edge, per bank
``rd_ok_next``     bank out   value ``rd_ok`` takes at the next edge, per bank
``wr_ok_next``     bank out   value ``wr_ok`` takes at the next edge, per bank
=================  =========  ================================================

In cycle t the registered lookups are combined with the entry's valid,
ready, hit and capped bits of cycle t, the direction, the masks of the pick
in the register and the blocks of cycle t (urgent refresh, maintenance, an
urgent MR4 poll). Each of these is found by comparing the
rank and bank registered with the lookup with the one request behind it, so
no per-bank vector is indexed by entry in the pick cycle and the rank and
bank inputs of the queue stay off the pick path. The registered rank and
bank equal those of every candidate, because a candidate must be settled
(below). The age pick follows, then the winner fields and the select of
the row sources. The pick does not filter the candidates by class. Instead
kmc_sched_queue precomputes from the entry fields alone, for every pair of
entries, whether one beats the other (a higher {capped, urgent} class, or
the same class and older), and a candidate wins when no other candidate
beats it. This is the same winner as the oldest candidate of the highest
class present, and the candidates enter only the last AND-OR of the pick.
The traffic hold stops every entry pick and every bypass, so it is applied
once behind the queue picks. The bypass checks the idle flag and the
maintenance block of each new entry beside the select of the new entries. Every field and flag of an entry is masked
with its valid bit before it reaches the picks, so the unknown fields of
empty entries cannot make a pick unknown on gates.
Maintenance, refresh, the MR4 poll, miss and idle precharges and the bypass
below use the registered flags of cycle t directly. Every pick is therefore
checked against the flags of its own pick cycle, and the masks of the
section above cover the one pick in the register, as before.

Two rules differ from a pick made from the queue of cycle t alone:

* An entry is a candidate only when the previous cycle presented it valid
  with the same rank and bank. A new entry waits one cycle, except through
  the bypass below. This also covers a slot freed and taken again in one
  cycle (review row ER-4): the new entry has another rank or bank, or it
  shares the bank of the old one and with it every looked-up flag.
* The cap block of a bank (a ready capped miss and no ready capped hit) is
  the one of the previous cycle. The bank of an ACT in the pick register
  has no cap block in the next cycle, because its row hits change only
  then. Otherwise a capped PRE could close the row just opened for a capped
  entry before its column pick.

An ACT for a new entry in an idle bank is taken in its first cycle by a
bypass, so that AR accept to ACT stays at 6 cycles in an idle controller.
It applies when every new entry of its queue in that cycle names the same
bank and row (a read and its check-byte fill do), that bank held no ready
entry in the previous cycle, no column pick is made, and the ACT is allowed
by the flags and masks of cycle t. A read is taken before a write, and the
bypass ranks below every entry row pick, so it never overtakes an older
entry that can take the row slot.

Entries that are not ready do not stop the bypass. With ECC, a read that
misses the check-byte cache waits for its fill, and a fill that was not
inserted beside its read comes later from the internal queue. Such a fill
would otherwise wait one cycle for its lookup behind its own read. Each
fill holds one of the four reserved read entries until its column pick, so
that cycle shows directly in random reads with ECC.

The bound checker asserts that every column pick and every ACT was allowed
by the ready flags of its pick cycle, that a bypass ACT serves a live
entry with its row in a bank that held no ready entry in the cycle before, and
each mask of the section above against the pick in the register. The
checker is part of the kmc_sched proof.

The scheduler is split into these modules:

=======================  ==================================================
module                   contents
=======================  ==================================================
``kmc_sched``            pick registers, masks, field masks, maintenance,
                         MR4 poll, column and row selects
``kmc_sched_queue``      candidates, the beats matrix, age picks and winner
                         fields of a queue
``kmc_sched_entry``      per-entry lookup registers and candidate bits
``kmc_sched_pick``       candidates that no other candidate beats
``kmc_sched_select``     fields of a one-hot winner
``kmc_sched_summary``    hits, busy banks and cap blocks per bank
``kmc_sched_refresh``    refresh targets and the refresh step per rank
``kmc_sched_close``      miss precharge and idle close
``kmc_sched_bypass``     ACT for a new entry in a bank with no ready entry
``kmc_sched_row``        priority of the row sources
``kmc_sched_direction``  column direction
``kmc_sched_order``      capped stamps and the order of both queues
=======================  ==================================================

kmc_sched_order sits inside kmc_sched_direction, and kmc_sched_select
serves kmc_sched, kmc_sched_queue, kmc_sched_bypass and kmc_sched_order.

Issued column commands and data
-------------------------------

``rd_issue_*`` and ``wr_issue_*`` are registered with the PHY slots, so
they are high in the cycle the command is on the PHY. kmc_dp presents write
beats WL and WL + 1 cycles after ``wr_issue_valid`` and raises ``wr_done_*``
in the cycle of the second beat. ``merge_done_*`` pulses once per merge, one
cycle after its second half is written. ``fwd_done_*`` pulses one cycle
after the second forwarded beat is on ``ret_*``. It keeps a tag FIFO of RD and MRR commands in issue order and
pairs it with ``phy_rd_valid`` beats. PHY data has priority on ``ret_*``;
forwarded beats use the free cycles. MRR data leaves on ``mrr_*`` instead of
``ret_*``.

kmc_dp_write registers each port beat and writes it to its buffer half in
the next cycle, or one cycle later when a merge read of that half collides
with a write-out read. The first beat is registered in G + 1 with the slot
and merge bit of that cycle. When ``wbuf_lost`` is high in G + 2, the
first beat is written to the ``wbuf_slot`` of G + 2 with its own strobes
as the slot mask, and its merge read (if still waiting) is not made. The
merge read of G + 1 from the old target has no effect.

RAM macros
----------

Arrays of more than 4,096 bits are built from the ASAP7 platform's macros
inside the RAM wrappers, and smaller arrays stay in flops. kmc_ram_1r1w
tiles the word across the shallowest one-read one-write register file that
holds the depth (fakeregfile_32x46 up to 32 words, fakeregfile_64x64 up to
64 and fakeregfile_128x64 up to 128). Every tile sees the same addresses,
so the wrapper keeps the one-cycle registered read of the flop version, and
a deeper array stops elaboration. The single-channel build instantiates
fakeregfile_32x46 and fakeregfile_64x64 only, and its file list names those
two. The full build also uses fakeregfile_128x64 for the ECC side fields of
reads, so its file list and the synthesis macro list name all three.

kmc_ram_1r1w has one write enable per byte (``wr_byte_enable``, byte ``b``
covering bits ``8b`` to ``8b + 7``). Inside the wrapper each byte enable
drives the bit mask of its eight bits, so a byte may straddle two tiles of
fakeregfile_32x46, and the flop version writes only the enabled bytes.

=========================================  ======  ============  =====================
buffer                                     build   words x bits  macros per instance
=========================================  ======  ============  =====================
read reorder buffer, per port and channel  full    32 x 256      6 x fakeregfile_32x46
read reorder buffer                        single  64 x 256      4 x fakeregfile_64x64
kmc_dp write buffer, per half line         both    32 x 256      6 x fakeregfile_32x46
check-byte cache, per channel              full    64 x 256      4 x fakeregfile_64x64
ECC side fields of reads, per channel      full    128 x 40      1 x fakeregfile_128x64
=========================================  ======  ============  =====================

Only the check-byte cache uses the byte enables, and the other buffers tie
them high. kmc_dp still merges a partial write by reading the old half line
and writing the merged word whole. No buffer needs a second write port. The
reorder buffer takes returns from both channels in one cycle, and it does so
because each channel writes its own RAM (the tag's channel bit selects it).
The check-byte cache makes at most one read (a lookup or a write-back half)
and one write (a fill beat or a check-byte update) a cycle, which a single
register file row of 32 check bytes serves without banking. A lookup of a
row that is written in the same cycle takes the written bytes from a bypass
register in kmc_ecc_store.

The wrapper, and the simulation models of the macros in
``rtl/fakeregfile_*.v``, behave as follows. A read
of the word being written in the same cycle returns the old word, and
``rd_data`` holds its value while no read is enabled. The flow reads the
macros from their Liberty views as black boxes and never sees the models.

Inline ECC
----------

kmc_ecc answers the grant register in cycle G, beside the insert compare of
kmc_cmdq, but its tag compare is made one cycle earlier. kmc_top_ports
sends each channel the lines at the heads of its request FIFOs
(``arb_head_line``, the reads of every port and then the writes). In the
arbitration cycle H = G - 1, kmc_ecc compares all of them, and the line of
the scrubber, with the 32 tags and the valid and fill state as they will be
registered at the end of H, including an entry allocated in H. The results
are registered per FIFO, and in G the grant's port and write bit only select
one. The granted line must therefore be the head of its FIFO in H, which the
bound checker of kmc_ecc asserts. The answers in G are:

* ``ecc_index`` names the cache entry of the line, taken in G on a miss.
  ``ecc_wait`` marks a read that must wait for a fill, and
  ``ecc_fill_now`` asks kmc_cmdq to insert that fill beside the read on a
  free reserved read entry (``ecc_fill_taken``). A fill not taken goes to
  the internal queue.
* A read waiting for a fill becomes ready in the cycle after the fill's
  column pick. ``fill_pick_*`` is registered and names the fill's cache
  entry in the cycle after that pick (P + 1), so the wait flags that
  kmc_ecc registers in P still show the fill queued. kmc_cmdq therefore
  ignores ``ecc_wait`` and ``int_wait`` for that entry in P and P + 1, and a
  read inserted in either cycle does not wait.
* ``ecc_block`` is registered. While it is high ``rd_free`` and ``wr_free``
  read zero.
* ``pin_wr_*`` is registered and pins the check-byte line of every granted
  port write in G + 1, a merging write included. When the merge is
  confirmed in G + 1, ``pin_drop_*`` gives that spare pin back in G + 2. A
  write that loses its merge keeps the pin of G + 1 for its own entry. The
  entry looked up in G is neither evicted nor written back in G + 1, so
  every pin finds its entry in place. A read entry is unpinned by the
  lookup of its check bytes or by ``fwd_done``.
* ``rmw_req_*`` is registered in G + 1 for a write with a partly written
  word. kmc_ecc inserts a fill first if the check bytes are missing, then
  the read-modify-write read with ``int_target`` naming the write slot.
  At most four read-modify-writes are between that queue and their merge.
* ``int_ready`` for a fill may use any reserved read entry, and for a
  read-modify-write read any but the last. An internal write is inserted
  not ready until kmc_dp reports on ``int_done_*`` that both halves of its
  data, sent by kmc_ecc on ``ib_*``, are in the slot.
* A check-byte write-back is queued with every mask bit set. kmc_ecc reads
  the cache RAM for it after the pop, one half at a time in cycles without
  a lookup, clears the dirty bits of that half in the same cycle, and sends
  the half with those dirty bits as its ``ib_mask``. Up to four
  write-backs are between their queueing and their second RAM read.

The scrubber (kmc_ecc_scrub inside kmc_ecc) works through the same ports:

* It looks up its line in a cycle with ``grant_valid`` and ``ecc_block``
  low, from its second cycle of asking on, so that the line was already
  compared in the cycle before. The lookup counts as a write, so it brings
  no fill, and it pins the entry until the check-byte update of the
  write-back.
* Its write-back is an internal write of ``int_kind`` 1 with an empty
  mask. kmc_cmdq places it on a reserved write entry other than the last,
  marked to update its check bytes (``wr_issue_ecc`` when it issues) and
  with the read-modify-write flag instead of the no-data flag, and sends no
  B for it. ``int_slot`` in the pop cycle names the
  slot.
* The scrub read goes ahead of the read-modify-write queue of kmc_ecc,
  within its limit of four in flight, and is inserted as kind 3 with
  ``int_target`` naming the write-back slot.
* While ``scrub_valid`` is high, kmc_dp treats kind 3 beats for
  ``scrub_slot`` as scrub beats. The merge engine ignores the stale slot
  mask and writes the whole corrected line with a full mask. Their
  uncorrectable words are logged with kind 2.
* ``scrub_keep`` is valid with ``rmw_done`` of the scrub slot, and
  kmc_channel_queues passes its inverse to kmc_cmdq as ``rmw_done_poison``
  of that slot. For an internal entry kmc_cmdq reads poison as a drop. A kept
  write-back gets a full mask. A dropped one, or the write-back of a clean
  line, is retired by kmc_cmdq, and the scrubber releases its cache pin in
  the same cycle.
* A write grant in any cycle after the scrub read was popped from the
  internal queue, to the same line, drops the write-back.

kmc_cmdq registers ``rd_issue_kind``, ``rd_issue_index``, the line and
``rd_issue_target`` with the pick, so they are valid with ``rd_issue_valid``.
Kind 0 is a plain read or MRR, 1 a port read with ECC, 2 a fill and 3 a
read-modify-write read.

In kmc_dp a read beat of kind 1 or 3 looks up its check bytes in the
cycle after the PHY beat is registered, at the first beat of the line.
The syndrome is registered one cycle later, the corrected beat is in the
return register one cycle after that, and the return register is loaded
four cycles after ``phy_rd_valid`` instead of two. Fill beats write the
cache in the cycle after their PHY beat and never reach the return
register. Read-modify-write beats go to the merge engine, which reads the
slot half, keeps the bytes of the slot mask, writes the half back whole,
and pulses ``rmw_done`` after the second half.

A write issued with ECC queues its check-byte update. The update enters the
cache when every read of kind 1 or 3 issued before the write has looked up
its check bytes, at most one update a cycle. ``wr_done`` is sent when both
the data and the update are out, one slot a cycle, so with ECC it comes at
least one cycle after the second beat.

Refresh
-------

kmc_ref holds ``ref_req`` per rank with its type, bank and urgency from a
register. On ``ref_grant`` it counts the command as paid and moves the
rotation pointer, and the request it shows in the next cycle may already be
the next one. The scheduler's mask keeps it from granting a second refresh
to that rank in the blind cycle.

kmc_ref also reports to kmc_pwr, each from a register and so one cycle
behind the state it shows (``ref_due`` goes to the scheduler as well):

* ``ref_owed`` per rank, debt above zero while refresh is enabled,
* ``ref_due`` per rank, debt at P or target age at P rotations, low while
  the rank is frozen,
* ``poll_waiting`` per rank, an MR4 poll of that rank waiting to issue.

``pay`` per rank turns the rank to REFAB payment. Its request then asks for
REFAB to bank 0, always urgent, while debt is above zero or the rotation
target is at its age limit. A grant in this
mode restarts every age, lowers debt by the targets per rotation as the
specification states, and leaves the rotation pointer where it is. The mode
follows ``pay`` only after the rank's request has been low for two cycles,
so a grant always finds the command type of the request it answers, also
from a scheduler that grants one cycle later than ours. A REFAB request is
also withheld in the cycle after its grant, the time the new debt takes to
reach kmc_pwr and come back as a lower ``pay``. A change of ``pay`` reaches
the request within three cycles. ``freeze`` stops the refresh clock, debt
and ages in the cycle it is high. ``init_done`` is STATUS.init_done. While
it is low the refresh clock and every age are held at zero. ``ev_postponed`` and ``ev_overrun`` (one
bit per rank each) and ``ev_pullin`` are registered pulses. The register
file adds both bits of ``ev_postponed`` of every channel to
CNT_REF_POSTPONED, and likewise ``ev_overrun`` to CNT_REF_OVERRUN, so
intervals of both ranks that pass in one cycle count twice. ``ev_overrun``
also feeds the refresh error log and IRQ_STATUS.ref_overrun.

Timing set swap
---------------

``swap_req`` is a level held until ``swap_done``. kmc_bank swaps in a cycle
in which every bank of the channel is closed, every counter has run out and
no pick is placed, and pulses ``swap_done`` in the cycle ``timing_sel``
shows the new set. kmc_bank_tset counts the quiet time, the ticks since
every counter ran out with no pick placed or since the last swap, and also
waits until each relation field of the set in force plus the quiet time
reaches the same field of the other set. The count restarts at a swap,
because the other set may be rewritten while it is not in force. Every command before the swap is then far enough
from every command after it under the new set, without a second count per
counter. A request still high in that cycle is ignored, and so is
a request during reset. The switch sequencer closes every bank before it
asks, so the bank check does not delay a switch. It makes the closed-bank
rule hold at this interface for any requester.

While ``ref_step_target`` is high, kmc_ref works out its phase step from the
timing set that ``ref_target_sel`` selects (kmc_ref's ``timing_target``
input) instead of the active one. ``step_ready``
is registered. It is high once the step in use belongs to the interval
selected in the cycle before, at most two divider rounds (52 cycles) after
a change, so it can stay high for one cycle after the selection changes.
kmc_pwr raises ``ref_step_target`` in FREQ, at least one cycle before it
reads ``step_ready`` in SWAP. In the ``swap_done`` cycle,
when the granularity changes, kmc_ref converts ages and rotation pointer,
debt in the cycle after and the floor of -L on debt in the cycle after
that. Both ranks must be frozen from the cycle before ``swap_done`` to two
cycles after it. The SRX of a switch comes later than that, because
kmc_pwr leaves SWAP only in the cycle after ``swap_done``.

Maintenance
-----------

``maint_valid`` with its command is held until ``maint_ready``, except
that kmc_pwr withdraws a command of its own other than PDX and SRX in the
cycle after one in which it waited while ``ref_due`` of its rank was high.
The scheduler reads the same ``ref_due`` and holds the command then, so
it never takes one that is withdrawn. kmc_pwr
owns every channel's maintenance port. kmc_init drives shared command
fields with a valid per channel, and kmc_pwr passes them through to a
channel in every cycle in which that channel's valid from kmc_init is high
(``init_maint_ready`` is the channel's ready in that cycle). kmc_init only
drives the channels of the routine it runs, and kmc_pwr issues none of its
own commands to a channel while a routine runs there, so the two never
meet. kmc_init waits for every channel of its routine to accept. MRR data
of maintenance MRRs returns on the channel's ``mrr_*``.

Power and switch sequencer
--------------------------

kmc_pwr has one part per channel (kmc_pwr_channel) and one job controller
for training and frequency switches. Its inputs from a channel:

=================  =====================================================
signal             source and timing
=================  =====================================================
rank_pending       OR of ``bank_busy`` over the rank's banks
rank_pd, rank_sr   kmc_bank power state, commands placed before the cycle
rank_ready         ``prea_ok`` of kmc_bank (tXP, tXSR, tRFCab, open banks)
ref_owed, ref_due  kmc_ref, registered
ref_due_soon       kmc_ref, combinational: urgent now, or an interval of
                   the rank ends in this cycle or one of the next two
poll_waiting       kmc_ref, registered
step_ready         kmc_ref, registered
swap_done          kmc_bank
=================  =====================================================

Each channel part issues at most one command of its own at a time from a
register: PREA, PDE, PDX, SRE or SRX, chosen per rank from the rank's power
state in that cycle and its goal, with the ranks taking turns. The next
command of the channel is presented two cycles after the previous one was
taken, except PDE or SRE after the PREA of an entry. That one is presented
in the cycle after the PREA's ``maint_ready``, with ``maint_valid`` staying
high, so the scheduler's block on rank-wide maintenance keeps every ACT off
the rank between the two. If the goal changed in the PREA's cycle, data of
the channel is in flight then, or ``ref_due_soon`` of the rank is high,
the entry stops there and the rank stays awake with its banks closed. It
also stops there when the PDE or SRE is withdrawn. A PREA or SRE of the
CLOSE and SLEEP steps is loaded only while ``ref_due`` of its rank is low.

An idle entry starts with ``entry_hold``, a register that is ORed into
``traffic_hold``. It rises in the cycle after a rank is first wanted in
power-down or self-refresh while its ``rank_ready`` is high, and falls in
the cycle after the PDE or SRE is taken, or once no ready rank wants an
entry and none is presented. The hold therefore never waits for tRFCab,
tXP or tXSR of the entering rank. The PREA is
loaded only from the third cycle of the hold, with no beat counted in
flight, ``rank_ready`` of the rank high and ``ref_due_soon`` low. The SRE of the SLEEP step is
loaded only while ``rank_ready`` of the rank is high, so the scheduler
takes it at once, and with ``ref_due_soon`` low. Every PDE and SRE is
thus on the PHY three cycles after the last ``ref_due_soon`` it was
decided on.

The goal of every rank is to keep its state from reset until
``init_done`` and in every step in which the microcode engine may drive
the channel, so no command of the channel part meets one of the engine's.

The idle count of a rank restarts in every cycle with ``rank_pending`` or
the wake hint (OR of the ports' ARVALID and AWVALID pins, taken
combinationally). A wake hint in cycle t puts a PDX in the channel's pick
register in t + 2 at the earliest, and on the PHY in t + 3.

``ref_freeze`` is ``rank_sr`` passed straight through, so the refresh clock
stops in the cycle after the SRE is placed, which is the cycle the SRE is
on the PHY, and restarts the same way after SRX.

The data in flight of a channel is counted from the PHY ports: two read
beats for every RD or MRR on the PHY, two write beats for every WR, less
one for every ``phy_rd_valid`` and ``phy_wr_valid``. A command picked in
the cycle before ``traffic_hold`` rises reaches the PHY two cycles later,
so the count is trusted as drained only from the third cycle of an entry
hold and the fourth of a job's hold.

The job controller steps through these states. Every step waits until
each channel of the job reports it done.

=======  ==============================================================
state    done when
=======  ==============================================================
WAKE     every rank awake and ``rank_ready``, data drained, own command
         port idle
CLOSE    a PREA taken for every rank, then no ``ref_due`` (for training
         no ``ref_owed`` either)
RUN      ``init_busy`` seen high (``run_req`` is high until then)
ROUTINE  ``init_busy`` low again
SLEEP    every rank in self-refresh (PDX first for a rank in power-down,
         SRE once its ``ref_due`` and ``ref_due_soon`` are low and its
         ``rank_ready`` high)
FREQ     every channel's ``phy_freq_ack`` seen
SWAP     every channel's ``swap_done`` seen and every ``step_ready``
EXIT     every rank awake, with ``rank_ready`` seen since its SRX
RESUME   one cycle, ``traffic_hold`` low
=======  ==============================================================

``traffic_hold`` is high for the job's channels in every state but IDLE and
RESUME (``job_hold``), and for a channel whose part holds it for an idle
entry. ``run_entry``, ``run_channels`` and ``uc_point`` are stable while
``run_req`` is high. ``ref_step_target`` is high in FREQ and SWAP, when
every rank is frozen and the step is unused. A switch runs WAKE, CLOSE, the
pre routine, SLEEP, FREQ, SWAP, EXIT, the post routine and RESUME. A
training job runs WAKE, CLOSE and its routine, and then returns to IDLE.

In CLOSE, ``ref_pay`` of a rank is high from the cycle after its PREA is
taken while the rank has ``ref_due``, or in a training job ``ref_owed`` or
``ref_due``. kmc_ref then pays by REFAB, and one REFAB covers a whole
rotation, so a rank at the postponement limit is paid with one or two
commands of tRFCab each instead of a string of per-bank refreshes spaced
by tpbR2pbR. A rank whose ``ref_due`` is high when CLOSE starts gets its
PREA only once its rotation has served the urgent refresh, so it pays by
REFAB only what falls due after that. CLOSE waits until the payment is done
on every rank of the channel, so that the routine does not start by waiting
for refresh. A
refresh that turns urgent during the routine is served at once, and the
routine's commands to that rank wait for it.

The cost count is set to one in the cycle after ``switch_start`` and grows
by one in every cycle without a ``phy_freq_req`` high, until an ACT, RD or
WR is on the PHY after RESUME, or until RESUME itself when ``rank_pending``
is low everywhere. ``switch_done`` and ``switch_cost`` (the count less tXSR of the
new set, rounded up) follow one cycle later. ``switch_refused`` is a
registered pulse one cycle after the refused ``switch_start``.

Module structure
----------------

A unit that grew past about 600 lines of logic is split into submodules
named by their job. The unit keeps its ports, and its submodules are
connected by name inside it, so the tables below matter only to someone
who reads or binds to internal signals. The single-channel build leaves
kmc_ecc and its submodules, kmc_ecc_enc, kmc_ecc_dec, kmc_dp_ecc and
kmc_dp_rmw out of its file list. kmc_map, kmc_arb, kmc_ref and kmc_init
are single modules, and kmc_pwr holds one kmc_pwr_channel per channel
beside its job controller.

The build parameters ``NUM_PORTS``, ``NUM_CHANNELS`` and ``ECC_PRESENT``
are passed down by name to the modules that declare them. kmc_channel and
the modules under it serve one channel and take no ``NUM_CHANNELS``. The
table lists every module of ``rtl/`` with the file lists that name it
(``rtl/kmc_full.f``, ``rtl/kmc_single.f`` or both) and the defaults of its
parameters. The build parameters default to the full build, and a parent
that overrides a parameter does so by name. Port names, widths and
directions are the ones declared in each module header.

===================  ======  =========================================================================
module               build   parameters and defaults
===================  ======  =========================================================================
fakeregfile_128x64   full    (none)
fakeregfile_32x46    both    (none)
fakeregfile_64x64    both    (none)
kmc_arb              both    ``NUM_PORTS`` = 4, ``NUM_CHANNELS`` = 2
kmc_axi_port         both    ``NUM_CHANNELS`` = 2, ``ECC_PRESENT`` = 1
kmc_axi_port_fifo    both    ``WIDTH`` = 8, ``BODY_ADDR_W`` = 2
kmc_axi_port_rob     both    ``NUM_CHANNELS`` = 2
kmc_axi_port_split   both    ``USER_W`` = 1
kmc_axi_port_wbuf    both    ``NUM_CHANNELS`` = 2
kmc_bank             both    (none)
kmc_bank_rank        both    (none)
kmc_bank_slots       both    (none)
kmc_bank_state       both    (none)
kmc_bank_timer       both    ``WIDTH`` = 8
kmc_bank_tset        both    (none)
kmc_channel          both    ``NUM_PORTS`` = 4, ``ECC_PRESENT`` = 1
kmc_channel_queues   both    ``NUM_PORTS`` = 4, ``ECC_PRESENT`` = 1
kmc_cmdq             both    ``NUM_PORTS`` = 4, ``ECC_PRESENT`` = 1, ``CIDX_W`` = 5
kmc_cmdq_age         both    ``DEPTH`` = 64, ``CAP_CNT_W`` = 13
kmc_cmdq_count       both    ``ECC_PRESENT`` = 1
kmc_cmdq_hazard      both    ``CIDX_W`` = 5
kmc_cmdq_hit         both    ``DEPTH`` = 64
kmc_cmdq_issue       both    ``CIDX_W`` = 5
kmc_cmdq_rd_cam      both    ``CIDX_W`` = 5
kmc_cmdq_wr_cam      both    ``CIDX_W`` = 5
kmc_csr              both    ``NUM_PORTS`` = 4, ``NUM_CHANNELS`` = 2, ``ECC_PRESENT`` = 1
kmc_csr_apb          both    ``NUM_PORTS`` = 4
kmc_csr_counters     both    ``NUM_PORTS`` = 4, ``NUM_CHANNELS`` = 2
kmc_csr_irq          both    ``NUM_CHANNELS`` = 2
kmc_csr_log          both    ``SOURCES`` = 2, ``ENTRY_W`` = 8
kmc_csr_shadow       both    ``NUM_PORTS`` = 4
kmc_dp               both    ``NUM_PORTS`` = 4, ``ECC_PRESENT`` = 1, ``CIDX_W`` = 5, ``LAT_W`` = 8
kmc_dp_ecc           full    ``CIDX_W`` = 5
kmc_dp_read          both    ``NUM_PORTS`` = 4
kmc_dp_rmw           full    (none)
kmc_dp_write         both    ``LAT_W`` = 8
kmc_ecc              full    ``NUM_PORTS`` = 4, ``CIDX_W`` = 5
kmc_ecc_dec          full    ``WORDS`` = 4
kmc_ecc_enc          full    (none)
kmc_ecc_intq         full    ``CIDX_W`` = 5, ``INTQ_PTR_W`` = 3, ``RMWQ_PTR_W`` = 2, ``WBQ_PTR_W`` = 2
kmc_ecc_scrub        full    ``CIDX_W`` = 5, ``LINE_W`` = ``KMC_LINE_W`` (28)
kmc_ecc_store        full    ``CIDX_W`` = 5, ``WBQ_PTR_W`` = 2
kmc_fifo_ptr         both    ``ADDR_W`` = 2
kmc_full             full    (none)
kmc_init             both    ``NUM_CHANNELS`` = 2
kmc_map              both    ``NUM_CHANNELS`` = 2, ``ECC_PRESENT`` = 1
kmc_pwr              both    ``NUM_CHANNELS`` = 2
kmc_pwr_channel      both    (none)
kmc_ram_1r1w         both    ``DEPTH`` = 32, ``WIDTH`` = 256, ``ADDR_W`` = 5
kmc_ref              both    (none)
kmc_sched            both    (none)
kmc_sched_bypass     both    (none)
kmc_sched_close      both    (none)
kmc_sched_direction  both    (none)
kmc_sched_entry      both    ``DEPTH`` = 64
kmc_sched_order      both    ``STAMP_W`` = 16
kmc_sched_pick       both    ``DEPTH`` = 64
kmc_sched_queue      both    ``DEPTH`` = 64, ``INDEX_W`` = 6
kmc_sched_refresh    both    (none)
kmc_sched_row        both    (none)
kmc_sched_select     both    ``DEPTH`` = 64, ``WIDTH`` = 8
kmc_sched_summary    both    (none)
kmc_single           single  (none)
kmc_top              both    ``NUM_PORTS`` = 4, ``NUM_CHANNELS`` = 2, ``ECC_PRESENT`` = 1
kmc_top_channels     both    ``NUM_PORTS`` = 4, ``NUM_CHANNELS`` = 2, ``ECC_PRESENT`` = 1
kmc_top_ports        both    ``NUM_PORTS`` = 4, ``NUM_CHANNELS`` = 2, ``ECC_PRESENT`` = 1
===================  ======  =========================================================================

FIFO pointers (kmc_fifo_ptr):

Every FIFO of the ports, the data path and the check-byte cache keeps its
storage in its own module and takes its pointers from kmc_fifo_ptr. The
depth is ``2**ADDR_W``. The module holds a read and a write pointer, each
with one wrap bit, and gives ``wr_addr``, ``rd_addr``, ``empty``, ``full``
and ``count`` from them. A push and a pop may share a cycle, a full FIFO
included. The user must never pop an empty FIFO, nor push a full one
without a pop in the same cycle.

kmc_fifo_chk is bound to every instance. It asserts those two rules, a
count no higher than the depth, flags that agree with the count, and a
count that moves by exactly push minus pop. A unit testbench that builds a
module with a FIFO must list ``rtl/kmc_fifo_ptr.v`` and
``dv/checkers/kmc_fifo_chk.sv`` both.

==================  ===========================================  ==========
module              FIFO                                         depth
==================  ===========================================  ==========
kmc_axi_port_fifo   body behind the head register, in the read   4, 2, 8
                    and write request FIFOs of each channel,
                    the R FIFO of kmc_axi_port_rob and the
                    filled line FIFO of kmc_axi_port_wbuf
kmc_dp_read         read tag FIFO, forward queue                 128, 64
kmc_dp_rmw          beat queue                                   8
kmc_dp_ecc          side FIFO, check-byte update queue           128, 32
kmc_ecc_intq        internal request queue, read-modify-write    8, 4
                    queue
kmc_ecc_store       write-back queue, ``ib_*`` beat buffer       4, 2
==================  ===========================================  ==========

AXI port (kmc_axi_port):

==================  ====================================================
module              contents
==================  ====================================================
kmc_axi_port_split  address capture and the split of a burst into one run
                    of beats per line visit, one instance for AW and one
                    for AR
kmc_axi_port_wbuf   W line buffer, write beats to the channels, B order
                    per ID and the B channel
kmc_axi_port_rob    read reorder buffer with one RAM per channel, the
                    ordering queues and the R channel
kmc_axi_port_fifo   request FIFO with a registered head and a bypass when
                    empty, also used inside the two buffers
==================  ====================================================

kmc_axi_port itself holds the read-side and write-side kmc_map and the
read and write request FIFOs of each channel. kmc_axi_port_fifo keeps its
head register and body storage, and takes the body pointers from
kmc_fifo_ptr.

A WRAP burst whose window covers several lines and starts inside a line
visits its first line twice, with its first beats and with its last. The
splitter marks the first run of such a burst ``run_keep`` and its last run
``run_repeat``, both from registers, and the line is still one request:

* The W buffer fills both runs into one entry, so the byte mask holds both
  parts. The line goes to the map stage when the repeat run is complete,
  after the other lines of the burst. The repeat run takes no entry, but it
  waits for a free one like any other run.
* The read request goes out with the first run. The repeat run takes a slot
  in the ordering queue and makes no request. Its beats, present bits,
  responses and decode error are read from the slot of the first run, which
  is freed only after the repeat run has left on R. Each queue head carries
  the slot its data comes from, so the release pick reads no further
  descriptor.
* A decode error of that line is counted once, with the first run.

Register file (kmc_csr):

=================  =====================================================
module             contents
=================  =====================================================
kmc_csr_apb        APB capture, decode, read mux, access check, strobes
kmc_csr_shadow     address map, timing sets, shadows and committed copies
kmc_csr_irq        interrupt status and enable, ECC and refresh error
                   logs
kmc_csr_log        one error log, instanced for the ECC log and for the
                   refresh overrun log
kmc_csr_counters   event counters
=================  =====================================================

kmc_csr itself holds CTRL, UC_ENTRY, TRAIN_TIMEOUT, the store write and the
switch control and status. The byte-masked register write ``merge_word`` is
one function in ``kmc_csr_merge.vh``, which kmc_csr and kmc_csr_shadow
include.

An error log takes one entry and one valid bit per source, lowest source
first. Each entry carries the fields that the register shows. An ECC entry
is the channel beside the low ``KMC_ECC_ERR_W`` bits of the kmc_dp_ecc
entry, and a refresh entry is the overrun slot number (channel and rank).
The log keeps the lowest source that is valid. It sets overflow for every
other valid source, for an entry that arrives while the log holds one, and
for a valid source whose ``log_lost`` bit is set. The ECC log drives
``log_lost`` from the flag of further uncorrectable words in the beat
(``KMC_ECC_LOG_MORE``), because kmc_dp_ecc sends one entry per beat, for
its first uncorrectable word.

Command queue (kmc_cmdq):

=================  =====================================================
module             contents
=================  =====================================================
kmc_cmdq_rd_cam    read entries, their line compare, waits, row hits and
                   the fields of the picked entry
kmc_cmdq_wr_cam    write entries, their line compares, merge and hold
                   counts, waits, masks and B state
kmc_cmdq_age       age matrix and age-cap flags, one per CAM
kmc_cmdq_hit       row-hit update of a set of entries by the row pick
kmc_cmdq_count     occupancy counts and the arbiter credits
kmc_cmdq_hazard    line hazard decisions of the insert, the merge and
                   forward checks against the pick register of G + 1,
                   and the ``wbuf_*`` and ``fwd_*`` registers
kmc_cmdq_issue     B responses, check-byte pins, ``rmw_req_*``,
                   ``fill_pick_*`` and the issue information of a pick
=================  =====================================================

kmc_cmdq itself holds the insert select, the free entry search, the row
hit at insert, the wait flags and bank-busy vector, and the age-cap
prescaler. Every index it receives is decoded to a one-hot vector once,
and the CAMs see only those strobes.

The merge decision of a write comes from the line compare late in G, so
the write CAM does not wait for it. The free entry that the insert would
take is claimed in G from the insert select alone, and it loads the
fields, the control state, the row-hit bit and the age matrix row of the
new write. Only its valid bit waits for the decision, and its ready bit is
held low in G and formed in G + 1 from the entry's own registers. A write
that merges therefore leaves new fields in a free entry, which no unit
reads because the entry is not valid. For the same reason the age-cap
flags of entries that are not inserted in a cycle are updated from
``wr_valid_kept``, the valid bits without the insert.

Bank state and timers (kmc_bank):

=================  =====================================================
module             contents
=================  =====================================================
kmc_bank_tset      timing set in force, swap, column timings plus one
kmc_bank_state     open state and row per bank, rank power state, and
                   the per-bank timers
kmc_bank_rank      rank and bank-group timers, tCCDR, read-to-write
                   turnaround and the four-activate window
kmc_bank_slots     PHY slot registers and issue reports
kmc_bank_timer     one down-counter, instanced per timer
=================  =====================================================

The pick decode, the rank conditions and every ready flag register stay in
kmc_bank itself.

Data path (kmc_dp):

=================  =====================================================
module             contents
=================  =====================================================
kmc_dp_write       write-out delay line, PHY write registers, beat
                   merging, byte masks and the two buffer halves
kmc_dp_read        read tag FIFO, PHY beat register, forward queue and
                   holding register, return registers
kmc_dp_ecc         check-byte lookup, SEC-DED decode and encode, fills
                   and error log
kmc_dp_rmw         read-modify-write merge of partial writes and scrubs,
                   poison per word
=================  =====================================================

kmc_dp itself selects ``wr_done_*`` by ``ecc_on`` and ties the ECC
outputs off in a build without ECC. kmc_dp_ecc takes the code from
kmc_ecc_enc (the check byte of one word) and kmc_ecc_dec (the two-stage
decode of the four words of a beat).

The queues of the data path keep their storage in their own module and
take read and write pointers, flags and count from kmc_fifo_ptr:

* the read tag FIFO (128 entries) and the forward queue (64) of kmc_dp_read,
* the beat queue of kmc_dp_rmw (8),
* the side FIFO (128, over kmc_ram_1r1w) and the check-byte update queue
  (32) of kmc_dp_ecc.

At the read latency bound the tag FIFO is pushed while full, in the cycle
that the oldest read takes its second beat. This is a push and a pop
together, and the beat reads its entry before the push overwrites it. The
side FIFO is pushed and popped with the tag FIFO, so only the flags of the
tag FIFO are used.

In the port and data path modules every register that steers control flow
has a synchronous reset. This covers the FIFO pointers, the split state,
the slot descriptors and ordering queues of the read reorder buffer, the
fill state and burst table of the W line buffer, and the poison bits of
kmc_dp_rmw. A payload register has no reset only where a reset valid bit
masks every read of it, and its declaration names that bit (for example
``// masked by burst_valid_reg``). The ready vector of the read reorder buffer
is therefore known for free slots from the first cycle after reset.

Check-byte cache (kmc_ecc):

=================  =====================================================
module             contents
=================  =====================================================
kmc_ecc_scrub      scrub line pointer and pace, the one scrub in flight
                   with its lookup, write-back and read requests, and the
                   keep or drop decision
kmc_ecc_intq       internal request queue (8 entries), read-modify-write
                   queue (4 entries), the push order of fills,
                   read-modify-writes, scrub write-backs and write-back
                   launches, and the ``int_*`` head
kmc_ecc_store      cache RAM with its write bypass, the queue of popped
                   write-backs (4 entries), their two RAM reads and the
                   two-beat ``ib_*`` buffer
=================  =====================================================

kmc_ecc itself holds the tags with the valid, dirty, pin and fill state,
the early compare of the FIFO heads, the victim and write-back candidate
choice and the grant block. Every queue of the unit keeps its storage in
its own module and takes its pointers, empty flag and count from
kmc_fifo_ptr, so the FIFO checker is bound to each of them.

The tag store (``tag_reg``) and the payload of every queue have no reset.
Each read of them is masked by a valid bit or an empty flag that reset
clears. Every register that steers the lookup, the launch or the RAM
bypass is reset.

Channel (kmc_channel):

===================  ===================================================
module               contents
===================  ===================================================
kmc_channel_queues   kmc_cmdq, kmc_dp and kmc_ecc with the wires between
                     them, and the scrub poison select
===================  ===================================================

kmc_sched, kmc_bank and kmc_ref stay in kmc_channel with the MRR owner
select and the rank status outputs. The queue state, the picks, the bank
state and the issued commands cross between the two.

Top level (kmc_top):

=================  =====================================================
module             contents
=================  =====================================================
kmc_top_ports      the kmc_axi_port array with its return routing, and
                   kmc_arb
kmc_top_channels   the kmc_channel array with the write beat mux, the
                   slot 0 taps for kmc_csr and the training outputs
=================  =====================================================

kmc_init, kmc_pwr and kmc_csr stay in kmc_top with the gating of refresh,
MR4 polling and scrubbing by ``init_done``. The channel array instance is
``u_channels.g_channel[c].u_channel`` and the port array instance is
``u_ports.g_port[p].u_port``.
