Ordering and hazards
--------------------

Every line address maps to exactly one channel, so all requests to a line meet
in that channel's read and write CAMs. The CAM is the point of coherence: the
order in which requests to one line are inserted there is the order the
controller gives them. The ports own only the order of responses, through the
read reorder buffer and the B queue. Requests to different lines are reordered
freely by the scheduler, and nothing below applies to them.

We use these terms:

- A line request is one 64-byte line of a burst (one per beat for FIXED
  bursts). It carries a byte mask and becomes two 32-byte beats. A WRAP
  burst that starts inside a line and wraps back into it at its end still
  makes one line request for that line.
- A write is committed when it holds a write CAM entry, either a new one or by
  merging into an unissued entry. The commits to a line are numbered in insert
  order, and the line image ``k`` is the contents after the first ``k`` commits.
- An entry is issued once the scheduler has picked it. An entry picked in the
  same cycle as an insert compare counts as issued for that compare.

Reads and writes to one line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The insert compare decides every meeting on one line. The outcome is the same
whether the requests come from one port or from several, because the ports
keep no order between reads and writes.

=====================================================  ==========================================================
request meets, at insert                               outcome
=====================================================  ==========================================================
read, unissued write with every byte valid and no      Forwarded. The read takes a read entry and holds the write
merge pending                                          entry (not pickable, not freed) until both beats have been
                                                       read from the dp slot. Forwarded beats use return cycles
                                                       that PHY data leaves free.
read, unissued write with some bytes missing, with a   Waits until that write has issued, then reads DRAM.
merge pending, or with its read-modify-write not
finished
read, no unissued write                                Reads DRAM.
write, unissued write without forwarded reads          Merges its bytes into that entry and sets merge-pending. The
                                                       entry keeps its age and its waits. A merge adds no wait on
                                                       reads.
write, unissued write held by forwarded reads          Takes a new entry, which is not issued before the held
                                                       entry has issued. A later read uses the youngest entry.
write, no unissued write                               Takes a new entry. It is not issued until every read of the
                                                       line that was queued at its insert has issued.
write, write picked in this cycle or earlier           Takes a new entry, as above.
=====================================================  ==========================================================

The values a read may return follow from this table. A read inserted after
``k`` commits to its line returns image ``k`` in each beat. The only exception
is a read that waits on an entry into which later writes merge: a beat of it
may return any image from ``k`` up to the last merge into that entry before
the entry issued. A forwarded read returns image ``k``, because no write
merges into an entry that forwarded reads hold. The two beats of one line are judged separately, so with merges they
can come from different images. A testbench must accept exactly this range
and no other value. In particular a read never sees a write that took a new
entry after the read was inserted, because that write waits for the read.

The final contents of a line are image ``n`` after its ``n`` commits, so a
merge never loses bytes and a newer write is never overwritten by an older one.

Responses at a port
~~~~~~~~~~~~~~~~~~~

- R beats of one ID leave in request order. The reorder buffer keeps a FIFO of
  slots per ordering queue (IDs hashed to 8 queues per port) and releases the
  head once its data is there. Same-ID reads split across the two channels can
  return from the channels in any order and still leave in request order. IDs
  that share a queue are ordered as well, and IDs of different queues are
  free.
- B is sent per burst once every line of the burst is done, in AW order per
  ID. A line is done when it is committed, or, if it needs read-modify-write,
  when the merge with the read data has finished. Different IDs are free.
- Between R and B there is no order, as in AXI. A read whose AR is accepted
  after the B of a write to the same line returns that write or a newer one,
  because the commit came before the B. A read accepted before that B may
  return either.
- Between ports the order is the insert order at the channel, which the
  arbiter chooses. A master sees it as free.

Switch, refresh, training and power-down
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

None of these changes an ordering outcome. They only delay requests.

- Frequency switch. The schedulers stop issuing traffic commands. The CAMs
  keep accepting, and writes that get an entry are committed and can return
  their B during the hold. When an entry kind is full the arbiter stops
  granting that kind, the port FIFOs fill and the AXI ready signals fall.
  Forwarded reads keep reading out, because they need no DRAM command. Nothing
  is dropped, and the entries are issued after resume under the same rules.
- Refresh. An urgent refresh blocks ACT and column commands to its bank, pair
  or rank. The entries there wait, and requests to other banks go on.
- Training. Traffic is held from the grant to the acknowledge, like a switch
  hold.
- Power-down and self-refresh. The rank exits before its first command (exit
  starts on ARVALID or AWVALID). The requests wait in the CAMs.

Inline ECC
~~~~~~~~~~

Line columns 28 to 31 of every row hold check bytes. AXI requests to them are
ECC holes (see decode errors below), so only kmc_ecc reads and writes them,
through the same CAMs and under the same compare.

- A data read whose check bytes are not all valid in the cache inserts an
  ECC-line read, unless an ECC-line read of that cache entry is already
  queued or picked. The data read is not picked before the queued ECC-line
  read has been picked, so the fill arrives first. A fill writes only bytes that are
  not yet valid.
- An ECC-line read is never forwarded. It waits for an unissued check-byte
  write-back of the same ECC line to issue.
- A write's new check bytes do not enter the cache while an older read of the
  same line is still to be decoded. They wait behind those reads, so each read
  decodes against the check bytes of the data it read.
- A cache entry is not evicted while a data read of its lines is queued or in
  flight, a fill or a deferred check-byte update of it is pending, or a write
  of its lines is queued with its read-modify-write finished.
- A write with a partially written 64-bit word inserts a read-modify-write read
  of its line. That read goes under its own write entry (it neither waits on
  it nor forwards from it). The entry is not pickable until the read data has
  been merged and re-encoded. A later merge that writes part of a word the
  merge has not covered starts another read-modify-write read.

Errors of partial writes are decided per word as follows.

=================================================================  ==========================================
case                                                               outcome
=================================================================  ==========================================
partial write over an uncorrectable word                           word poisoned (written with the two low
                                                                   check bits inverted), B SLVERR, logged
word written in full                                               encoded clean, B OKAY
partial merge into a poisoned word                                 stays poisoned, B SLVERR
full overwrite of a poisoned word                                  poison cleared
read forwarded from a poisoned word                                SLVERR on that beat
read from DRAM of a poisoned or uncorrectable word                 SLVERR on that beat
=================================================================  ==========================================

In commit order, a write gets B SLVERR exactly when a word it writes in part
holds uncorrectable or poisoned data just before its commit. A write that
merges into an entry whose read-modify-write is still outstanding gets its B
when that read's data has been merged.

Scrub
~~~~~

The scrubber reads a line as an internal request and writes the corrected data
back.

- The write-back entry is inserted first, not pickable, and is ordered
  behind an unissued write of the line like any other write. No write ever
  merges into it.
- The scrub read then goes under that entry. It is never forwarded, and it
  waits for the unissued write its write-back is ordered behind to issue,
  like a partial hit. The corrected line is merged into the write-back
  entry.
- The write-back is dropped if any write to the line was inserted after the
  scrub read entered the read CAM. It is also dropped if the line had an
  uncorrectable word, which is only logged. The decision is taken at the
  merge. A write inserted after the merge is ordered behind the write-back
  and is never lost.
- A write inserted between the write-back entry and the scrub read is
  ordered behind the write-back as well, so it also wins.
- A write-back that is kept is not a commit. It writes the data the line
  already holds, so a read forwarded from it returns that data. A read that
  meets a write-back not yet merged, or a dropped one, waits for it to
  issue.
- A dropped write-back, and the write-back of a clean line, never issue.
  The entry leaves the queue at the merge, and the reads and writes ordered
  behind it are released then, as if it had issued.

Reserved entries
~~~~~~~~~~~~~~~~

Each channel reserves four read and four write CAM entries (with their dp
slots) for kmc_ecc, and the arbiter never counts them. Of these, one read
entry takes only ECC-line reads and one write entry takes only check-byte
write-backs. Read-modify-write reads, scrub reads and scrub write-backs share
the rest, so they can never hold every entry that a fill or a write-back needs.
A check-byte write-back takes an ordinary write entry instead while at least
two are free, so write-backs are not limited to the reserved entries.

Decode errors
~~~~~~~~~~~~~

Decode errors are decided per line. The other lines of a burst are served
normally, and the response order is unchanged.

=========================================  ===============================  ==============================
line                                       read                             write
=========================================  ===============================  ==============================
within the mapped capacity, not a hole     served                           served
beyond the mapped capacity                 DECERR on both beats, no access  dropped, not committed
in an ECC hole (ECC enabled)               DECERR on both beats, no access  dropped, not committed
=========================================  ===============================  ==============================

A write burst with a dropped line returns DECERR on B. DECERR takes precedence
over SLVERR when a burst has both.

Ordering models
~~~~~~~~~~~~~~~

We checked these rules with two Murphi models before the RTL of kmc_cmdq and
kmc_axi_port was written. ``make model`` builds them with rumur and the C
compiler (``-O2 -mcx16``), runs each with a limit of five minutes, and writes
its outputs to ``build/model``. The models check exactly one response per
request, the read values allowed above, per-ID order, the final contents of
every line and deadlock freedom (a state that is not finished and has no
transition to another state). Cover points make sure each scenario reaches the
meetings it was written for. The runs of an older rule must find their
counterexample, and the target fails if one does not.

The message model (``model/ordering_msg.m``) has one AXI port with reads and
writes on ID 0 and a second port that meets it on line 0. Line 0 maps to
channel 0 and line 1 to channel 1. Each channel has one read entry and two
write entries, and one FIFO of depth one per port, kind and channel. Port 0
reads line 0 then line 1 (same ID, split across the channels), writes lines 0
and 1 in one burst and then beat 1 of line 1. Port 1 reads line 0 and writes
beat 0 of line 0. A frequency-switch hold can start and end at any point.
Responses travel as messages, and a message for a request that is not
outstanding is an error. A run explores 2,941,869 states in about 75 s on
eight threads of a loaded machine. An earlier version, with the first read a
two-line burst, ran past five minutes on the loaded machine, so that read now
covers one line and bursts appear on the write side only. One read entry per
channel lets the read CAM fill during a hold.

The pipeline model (``model/cam_pipeline.m``) is one channel, cycle by cycle:
two normal and two reserved entries in each CAM, the dp slots, one
check-byte cache entry, the PHY return FIFO in command order and the scrub
state. Each cycle one request or internal request is inserted (internal first:
check-byte write-back, ECC-line read, read-modify-write read, scrub write-back,
scrub read), any pickable entry is picked, the previous pick is placed, and
the PHY may return its oldest read. Merged beats reach the dp slot one cycle
after the insert. Five scenarios use two data lines and up to four requests
in any arrival order:

========  ==============================================================  =======  ======
scenario  requests                                                        states   time
========  ==============================================================  =======  ======
1         beat 0 of line 0, read, beat 1 of line 0, read                  1,366    < 1 s
2         full line 0, read of it, full line 1, read of it                260      < 1 s
3         ECC, line 0 word 0 uncorrectable, partial word 0 and full       803      < 1 s
          word 1, read, partial word 0, full word 0
4         ECC, scrub of line 0, full write of line 0, read                243      < 1 s
5         ECC, cache holds a dirty foreign ECC line, partial writes to    21,192   4 s
          lines 0 and 1, scrubs of lines 0 and 1
========  ==============================================================  =======  ======

The models leave out the row commands, bank timing and refresh (they only
delay), the direction watermarks and age caps (any pickable entry may be
picked, which covers every policy), reorder-buffer capacity, IDs of other
ordering queues, decode errors, and bursts longer than two lines. Byte masks
are modelled per beat (a write fills a beat or leaves it), with one partial
word per beat in the ECC scenarios. The pipeline model checks deadlock but not
livelock, so a schedule that starves an entry forever is not found.

Decisions
~~~~~~~~~

The architecture leaves these open. The models take them as stated, and the
RTL must follow them:

- The arbiter grants a write only when a write entry is free, even if the
  write will merge.
- Each port has separate read and write FIFOs per channel.
- The insert compare treats an entry picked in the same cycle as issued, for
  reads as well as writes.
- A merge keeps the entry's age and waits and adds no wait on reads. Reads
  waiting on the entry may return merged data.
- Read values are judged per beat, as stated above.
- Merge-pending blocks the pick. The models also let a write merge into an
  entry held by forwarded reads, and a read forward from a merge-pending
  entry. The command queue is stricter on both: such a read waits for the
  entry to issue, and such a write takes a new entry ordered behind the held
  one. Its outcomes are a subset of the modelled ones.
- Forwarded reads keep reading out during a switch hold.
- Read-modify-write reads go under their own entry. Scrub reads and ECC-line
  reads are never forwarded and wait for an unissued write of their line.
- New check bytes wait behind older reads of the line. Cache entries are
  pinned as listed above.
- The models insert internal requests before AXI requests. The command
  queue gives the AXI grant priority over its internal insert port instead,
  and this cannot starve the port. A read that needs a fill brings it in
  the grant cycle on a reserved entry. Other fills, write-backs and
  read-modify-write reads wait in an in-order queue of kmc_ecc, and while
  that queue is more than half full, or fewer than four cache entries are
  free to take, kmc_ecc holds ``rd_free`` and ``wr_free`` at zero. The grant
  register is then empty from the second cycle on, and the internal port
  inserts in every cycle that a reserved entry of its kind is free and no
  merge into the write queue is pending.
- With ECC a write that writes part of a word never merges, and no write
  merges into an entry whose read-modify-write is outstanding. Such a
  write takes a new entry ordered behind the unissued one, and its own
  read-modify-write read waits for that older entry to be picked. So no B
  waits on another write's merge, and the outcomes are a subset of the
  modelled ones.
- New check bytes wait for every read issued before their write, not only
  reads of the same line. This is stricter than the rule above and keeps
  one sequence count in place of a compare per line.
- B SLVERR follows the commit-order rule above, and DECERR takes precedence
  over SLVERR.

Counterexamples
~~~~~~~~~~~~~~~

Each older rule is kept in ``model/cam_pipeline.m`` as a constant. Line A
and line B are two lines of one channel. The last column names the tests
that bring about the same meeting on one line and the outcome that the
present rules give there. The tests reach the meeting with aimed or random
traffic and do not replay the trace cycle by cycle.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - older rule
     - trace
     - tests and expected outcome
   * - Pick leaves the pick set only when placed (``OLD_PICK``)
     - Port 0 writes beat 0 of A on an idle channel. Next cycle a read of A
       arrives and the write is picked. The cycle after, a write of beat 1 of
       A arrives and the same entry is picked again.
     - top_dr1 (minimum timings), top_same_line. One WR per write on the
       PHY. The read returns beat 0 of the first write and the old beat 1.
       A ends with both writes.
   * - No merge-pending, and a merge into an entry picked in the same cycle
       (``OLD_MERGE``)
     - Port 0 writes beat 0 of A. Next cycle port 1 writes beat 1 of A while
       the first write is picked. The merge lands after the slot was sent.
     - top_dr3 (narrow writes at the smallest write latency). Two WRs to A,
       both B OKAY, and a read of A returns both beats.
   * - Merge adds a wait on older queued reads (``NAIVE_MERGE_WAIT``)
     - During a switch hold port 0 writes beat 0 of A, port 1 reads A (waits
       on that write), port 2 writes beat 1 of A (merges). The entry waits
       for the read and the read waits for the entry.
     - cmdq_full, at unit level only. No hang. One WR with both beats. The
       read returns beat 0 of the first write, and beat 1 either old or from
       the second write.
   * - Forwarded read does not hold its write entry (``OLD_FORWARD``)
     - Port 0 writes A and reads it back while the write is picked (read goes
       to DRAM). It writes B and reads B (forwarded). The write to B is
       picked and freed while the read of A's PHY data has the return path.
     - top_dr2 (re-reads of lines just written, with the write CAM above its
       high watermark). Every forwarded read returns its own line's data,
       OKAY. No WR issues before its forwarded beats are out.
   * - Data read may overtake its ECC-line read (``OLD_FILL_ORDER``)
     - ECC on, cache cold. Port 0 writes a partial word 0 and a full word 1
       of A (word 0 of A has a double-bit error). The read-modify-write read
       is picked before the ECC-line read and its data returns first.
     - top_ecc_rmw_double. The ECC-line read issues first. Word 0 is
       poisoned, B is SLVERR and logged. A later read of A returns SLVERR on
       beat 0 and the written data on beat 1, forwarded or from DRAM.
   * - Check bytes enter the cache when the write is placed
       (``OLD_CHECK_UPDATE``)
     - ECC on. A write of A is issued, a read of A issues after it, then a
       partial write of A finishes its read-modify-write and issues while the
       read's data is still in flight. The read decodes with the new check
       bytes.
     - top_sr2 (a full write of a line issued while an older read of it
       waits for its fill). The read returns the data before the write with
       OKAY and no error is logged.
   * - Scrub drop window opens when the scrub read issues
       (``OLD_SCRUB_DROP``)
     - Scrub of A queues its read. A full write of A is inserted, and the
       scrub read is picked in the same cycle. A read of A forwards from the
       write. The scrub write-back is kept and merges over the write.
     - top_dr10, top_sr1, top_sr1_aimed (full writes to lines while their
       scrub read is queued). The write-back is dropped, a read returns the
       write's data and the line ends with it.
   * - Reserved entries shared by every internal request
       (``SHARED_RESERVE``)
     - ECC on, cache holds a dirty line of another row. Scrubs of A and B and
       partial writes to A and B. The scrub read of B (waiting on the write
       to B) and the read-modify-write read of B (waiting for its fill) hold
       both reserved read entries, so the fill of B is never inserted.
     - top_sr4 (cache full of dirty lines of other rows, scrubber at its
       highest rate, partial writes to as many distinct lines as there are
       reserved entries). No hang, all B responses OKAY, data matches.
