Design review
=============

The plan was reviewed before design work from the requirements and the plan
alone, and a second set of cases was raised against the plan later. Each row
gives the failing case, its severity, the fix or the reason for none, and the
test or run that covers it. A test named here is a ``make test`` target unless
the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A request granted just before its watchdog fires, while the other
       output buffer has started streaming, completes about 256 cycles past
       its budget, plus up to 31 queued completions.
     - High
     - A grant is asked only when the buffer is next and the port is free.
       The guard G covers grant to first beat, K/128 beats, the completion
       path and 32 queued completions.
     - ``tb_timeout`` (watchdog against commit at the fire cycle),
       ``tb_budget_edges``, ``ctx_unit``
   * - 2
     - A codeword waiting for its grant when the watchdog fires gets no
       answer, so its output buffer is never freed and both buffers, then the
       decoders and the flash stream, freeze.
     - High
     - Every grant request is answered with a grant or a refusal matched on
       tag and generation. The kill reaches the decoders and the output unit,
       and everything dropped releases its buffers.
     - ``tb_timeout``, ``tb_cancel`` (commit cycle), ``ctx_unit``, ``out_unit``
       (refusals), ``make formal`` (every grant request answered, in the
       context manager proof)
   * - 3
     - Erased pages, faults, wrong-length or killed bursts each keep a hard
       buffer, and the fifth hard burst holds ``fdata_tready`` low forever.
       A mid-burst kill that frees a buffer lets the rest of the burst reach
       its next owner.
     - High
     - The scheduler frees a buffer on every path, at TLAST when no job is
       submitted. A buffer being written is released at its burst's TLAST,
       never at the kill. An assertion checks that every buffer is free when
       the block is idle.
     - ``tb_erased``, ``tb_flash_errors``, ``tb_cancel`` (mid-burst), the
       scheduler checker in every top-level test, ``sched_unit``,
       ``make formal`` (buffer ownership, in the scheduler proof)
   * - 4
     - A burst issued before a block reset arrives after it on a reused read
       ID and streams as the new request's data.
     - High
     - The scrambler seed takes die, page address and codeword index, so a
       misrouted page fails its CRC. The channel sequencer must be flushed
       with the block reset.
     - ``tb_reset`` (reset with reads outstanding, stale bursts, access in the
       first cycle after reset), ``tb_meet_reset`` (a stale burst on the read
       ID of a new request fails its CRC)
   * - 5
     - A budget at or below G wraps the watchdog counter, and a budget of a
       few cycles is shorter than any timeout path.
     - Medium
     - The fire time is floored at acceptance. The budget field counts units
       of 64 cycles, so its smallest value covers the fixed timeout path.
     - ``tb_budget_edges``, ``ctx_unit``
   * - 6
     - With read-to-write lag P, writes of layer L-1 land during the first
       reads of L+1, and a column in L-1 and L+1 but not L is read stale.
       The same happens across the iteration wrap and for banks.
     - High
     - The schedule generator works from a cycle model with P stated and
       checks every pending write two layers back, across the wrap, and
       every bank pairing. The iteration length comes from the ROM.
     - ``ms_schedule`` (the generator replays the ROM through its cycle model),
       the pending-write assertion of the min-sum checker, ``ms_z64`` and
       ``ms_z512`` bit-exact
   * - 7
     - Phase one writes a Q block and phase two reads one every cycle, which
       a single-port memory cannot serve.
     - High
     - Three Q banks selected by the layer count modulo three.
     - ``ms_schedule``, the bank assertions of the min-sum checker
   * - 8
     - 273 blocks cannot be split evenly between the two APP banks in every
       row.
     - Medium
     - Each row's even and odd counts differ by at most one. Idle cycles of
       the ROM are counted in the iteration length.
     - ``ms_schedule`` (the ROM of this matrix keeps the bank rule, with its
       idle cycles in the iteration length), ``code_matrix`` (the split of
       every row, the column weights, the shape of the parity part and no
       4-cycles at Z = 512 and Z = 64, checked on the committed package,
       which must equal the generator's output), ``code_galois`` (rank and
       encoding)
   * - 9
     - A soft decode preempted by hard iterations would stop at a point set
       by its remaining cycle budget, which the C model cannot predict.
     - Medium
     - Soft decodes stop at success, at their depth's iteration limit or on
       a kill. The cycle budget belongs to the watchdog alone.
     - ``ms_z64`` and ``ms_z512`` (preemption in mid-decode, compared
       bit-exactly)
   * - 10
     - A hard codeword waits for two streams when a soft codeword takes the
       second output buffer.
     - Medium
     - A soft source takes a buffer only when the other is empty and no hard
       source waits, with the starvation rule of case 2 of the second review.
     - ``out_unit`` (hard before soft, soft waits for an empty buffer)
   * - 11
     - With 32 reads in flight and a 50 us read time the block delivers
       2.57 GB/s.
     - Medium
     - The throughput budget states the read-time bound, and the throughput
       test states the read time it uses.
     - ``tb_throughput_z512`` (read time 2,000 to 2,200 cycles)
   * - 12
     - 10,000 soft codewords at Z = 512 need over 30 million cycles of
       top-level simulation.
     - Medium
     - Failure-rate curves come from the C model against the NumPy model.
       RTL bit-exactness at Z = 512 is checked in the min-sum core's own
       testbench.
     - ``make ber``, ``ms_z512``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two errors in adjacent dual-diagonal columns satisfy their shared
       check, so each sees one unsatisfied check and the bit-flipping
       decoder leaves about 0.3 % of codewords at BER 1e-3 to the min-sum
       core, against a latency budget that allows 0.1 %.
     - High
     - When few checks remain unsatisfied, the bit-flipping decoder solves
       them as parity-only errors by substitution along the dual diagonal and
       lets the CRC decide.
     - ``bf_z64`` and ``bf_z512`` (adjacent dual-diagonal pairs),
       ``make bf_figures``, ``make test-tb_latency_z512`` (outside CI)
   * - 2
     - Clean pages every 288 cycles keep one output buffer busy at all
       times, so a finished soft decode never finds the other buffer empty
       and times out.
     - High
     - Once a hard source has been admitted ahead of a waiting soft source,
       the soft source takes the next free buffer.
     - ``out_unit`` (steady hard traffic with a soft source waiting),
       ``tb_soft_backpressure``, ``tb_soft_priority`` (a soft codeword passed
       over by a bypass codeword streams next)
   * - 3
     - The retry-budget rule sends a request to the uncorrectable tier when
       valley search does not fit, although the soft tiers would fit.
     - Medium
     - A tier that does not fit the remaining budget is skipped. Table retry
       uses as many entries as the budget allows.
     - ``seq_unit`` (skips of tiers 2 and 3 by budget), ``tb_soft`` and
       ``tb_valley`` (the ladder predicted by the reference model)
   * - 4
     - The scrambler seed needs a codeword index that no port carries.
     - High
     - The read command and the flash command carry a codeword index, kept
       in the context and used for the seed.
     - every top-level test draws codeword indices 0 to 3, for example
       ``tb_random`` and ``tb_end_to_end_z512``
   * - 5
     - After a read fault in a soft tier, the tier's other reads are merged
       into the next tier's buffer.
     - Medium
     - A failed multi-read tier sets the discard bits of its other reads and
       releases its buffer only after any burst being written ends. Every
       soft beat also names its reservation, so the assembler merges a late
       burst into no other tier (case 1 of the review of the soft path).
     - ``tb_soft_fault``, ``seq_unit``, ``asm_z64``
   * - 6
     - A flash command dropped by a kill before it is sent leaks its read ID.
     - High
     - A command whose read ID is allocated is always sent. Its burst is
       dropped on arrival.
     - ``make model`` (protocol model), ``tb_cancel`` (cancel before the read
       issues), ``tb_random``
   * - 7
     - Tier 0 and tier 1 reads of other tags offered back to back keep a
       start from the record write port of the sequencer, so a new request
       waits until its own watchdog ends it as timed out without ever
       having been started.
     - High
     - A start or sweep result held for ``StartHoldLimit`` cycles goes
       ahead of the round robin, and no new tier 0 or tier 1 read is picked
       until it is granted. A read claims the port only in its grant cycle.
     - ``seq_unit`` (starts beside back-to-back table retries),
       ``tb_start_wait``,
       ``tb_sweep_wait`` (sweep results beside table retries and fresh starts)

Review of the soft path
-----------------------

The soft tiers, the valley search, the offset history and the statistics
counters were reviewed in the same way before their design work, from the
requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A late burst of a failed soft tier is routed before its discard bit is
       set, reaches the assembler after the tier's buffer has been released,
       and is merged into the buffer of the next grant, which may be the same
       request's next tier.
     - High
     - Every soft beat carries the tag, generation and tier of its
       reservation, and the assembler merges only beats of the owner. A burst
       discarded by its last beat gives no read done.
     - ``asm_z64`` and ``asm_z512`` (beats of a non-owning reservation),
       ``syn_unit``, ``tb_soft_fault``
   * - 2
     - A buffer or slot granted in the cycle of a kill of its requester is
       never released, so ``STATUS.IDLE`` never returns and the tag never
       starts again.
     - High
     - The assembler and the tracker refuse a reservation in the cycle of its
       own kill. The sequencer drops a reservation of a killed tag, the
       scheduler withdraws a start in the kill cycle, and the core drops a job
       killed in its start cycle.
     - ``asm_z64`` (reservations that met their kill), ``trk_unit`` (sweep
       reservations offered in the cycle of a kill of their own tag and
       generation, of another generation and of another tag),
       ``seq_unit``, ``sched_unit``, ``ms_z64``
   * - 3
     - The units' busy bits would refuse a read command on a reused tag after
       its completion was taken.
     - High
     - None needed. The busy bits hold back only the first read of the next
       request on the tag and ``STATUS.IDLE``, and acceptance looks at the
       context alone, as the *Interface specification*, Requests, states.
     - ``tb_tag_reuse``, ``ctx_unit``
   * - 4
     - A hard codeword that fails the bit-flipping decoder while a soft decode
       runs can exceed 1,000 cycles, so the 99.9th percentile depends on how
       many hard codewords the bit-flipping decoder finishes.
     - Medium
     - The hard slot is loaded while the soft decode runs, and only a soft
       load already holding the map port (at most 72 column cycles) delays it.
       The bit-flipping decoder leaves 8.0e-4 of hard codewords at raw BER
       1e-3, under the 1e-3 that the percentile allows.
     - ``tb_latency_short_z512``, ``make test-tb_latency_z512`` (outside CI),
       ``make bf_figures``
   * - 5
     - The history rule was stated by send time, which a command held at the
       flash port cannot meet, and two close writes to one die had no stated
       order.
     - Medium
     - The rule is stated by acceptance after the completion is presented, and
       the order of close writes is free.
     - ``tb_history``
   * - 6
     - Valley offsets near saturation form a flat run that qualifies with a
       margin of 0, and a saturated sum could be read two ways.
     - Medium
     - A bin qualifies only when its width plus the margin is below both
       neighbours, and the offset is computed exactly and saturated once.
     - ``trk_unit`` (margin edges, margin 0, saturated offsets),
       ``tb_valley_flat``
   * - 7
     - The cycle at which a statistics clear meets a completion, and what a
       read returns during its wait states, were not stated.
     - Medium
     - A completion taken in the write's access cycle or later counts after
       the clear. A read includes every completion taken before its access.
       Decodes dropped by a kill are not counted.
     - ``tb_stats`` (completions from 3 cycles before to 4 after the clear),
       ``stats_unit``,
       ``make test-formal-tvn_stats`` (clear and event register from any count)
   * - 8
     - Statistics counters in a RAM would hold old counts after reset.
     - Medium
     - The counters are flops with reset.
     - ``stats_unit`` (resets), ``tb_soft_reset`` (statistics read zero after
       reset)
   * - 9
     - A write to an idle register in the cycle a read command is taken had no
       stated outcome.
     - Medium
     - The write is accepted and the new request uses the new value, because
       no unit reads the configuration for a request before its start.
     - ``tb_idle_write``
   * - 10
     - The point of commitment was not defined, so a request committed while
       the stream was busy could complete past its budget.
     - Medium
     - A request is committed by the output grant, which is asked for only
       while the output stream is free, and its first beat follows within
       four cycles.
     - ``tb_timeout``, ``tb_budget_edges``
   * - 11
     - Read-fault and wrong-length counts of dropped bursts were stated two
       ways.
     - Medium
     - A burst of a discarded read or of a cancelled or timed-out request
       counts nothing, and a kill within the burst leaves it free.
     - ``syn_unit``
   * - 12
     - The wrap of the error counters read as covering the saturating
       statistics counters.
     - Low
     - The wrap rule names the counters at 0x040 to 0x05C.
     - ``tb_registers``, ``make test-formal-tvn_regs`` (wrap from any count),
       ``make test-formal-tvn_stats`` (saturation from any count)
   * - 13
     - A write to an unlisted statistics word, and the window without the
       statistics counters, had no stated outcome.
     - Low
     - Both read zero with two wait states, ignore writes and raise no
       PSLVERR.
     - ``regs_unit``, ``stats_unit``, ``tb_stats_bare``
   * - 14
     - Which of several requests waiting for a buffer or slot is served first
       was not stated.
     - Low
     - The order is free, and a waiting request can time out.
     - ``seq_unit`` (reservation refused then granted), ``tb_sweep_cancel``,
       ``tb_meet_soft_wait`` (a request waiting for a soft buffer or sweep slot
       times out, and two waiting requests are both served)
   * - 15
     - With fewer than four sweep steps no bin has two neighbours.
     - Low
     - Stated in the valley rule, where the syndrome weight then decides.
     - ``trk_unit``

Review of the write path
------------------------

The write-path encoder was reviewed before its design work by one reviewer,
from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The last blocks of column 63 leave the rotator some cycles after the
       last information beat. A parity solve started at that beat misses
       them, or adds them to the next codeword, so every parity column is
       wrong.
     - High
     - The solve starts when the end token of column 63 has passed the
       accumulators. One set of accumulators serves, because the next
       packet's data beats wait for the last program beat of the current
       one.
     - ``enc_z64`` and ``enc_z512`` (every program beat of back-to-back
       packets against the C model), ``tb_write``, ``make test-formal-tvn_enc``
       (no data beat before the last program beat)
   * - W2
     - A completion given at the input's last beat reports a write that a
       later reset cuts short, and a completion with no room in the queue is
       lost while the completion port is held.
     - Medium
     - A completion is queued at the handshake of the last program beat, and
       a header is taken only while fewer than four packets await their
       completion.
     - ``enc_z64`` (queue full, reset during parity beats),
       ``tb_write_backpressure``, ``make test-formal-tvn_enc``
   * - W3
     - A reset in the middle of a program packet, followed by a packet in the
       first cycle after reset, reaches a channel sequencer that missed the
       reset as one packet of mixed pages, which it programs.
     - Medium
     - The header beat carries a start flag, and the channel sequencer drops
       a packet cut by a new start flag or not of 1 + N/128 beats
       (*Interface specification*, Program packet).
     - ``tb_write_reset``, ``enc_z512`` (reset during data and parity
       beats)
   * - W4
     - With no page type in the write header the NAND model cannot place a
       codeword in the cells of, for example, an upper page, and a read at
       that page type's levels returns other bits.
     - Medium
     - The page type is a field of the write header and of the program
       header.
     - ``tb_write`` (every page type written and read back),
       ``tb_write_soft``
   * - W5
     - A read of a page issued while its program packet drains returns the
       erased page, the old data or the new data, depending on the channel
       sequencer.
     - Low
     - The block does not order writes against reads, and a read of a
       written page is valid only after its write completion and the channel
       sequencer's program-done (*Interface specification*, Ordering against
       reads).
     - ``tb_random_write`` (reads beside writes, read-backs only after their
       completions)

Review of the parity rebuild
----------------------------

The cross-die parity rebuild was reviewed before its design work by one
reviewer, from the requirements and the whole plan, looking for faults in
the rebuild and where it meets the existing units. The reviewer also worked
through the CRC correction of an even number of peers, late peer words
against a slot taken again, cancel with peer reads outstanding and the
always-ready accumulate port, and found them sound. The rebuild time was
corrected to take the flash input of 288 beats a peer as the serial stage.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Request R names descriptor 5 and climbs tiers 1 to 4 while firmware
       rewrites descriptor 5 for another stripe. R reads peers of two
       stripes, each clean under its own seed, the lost member still
       matches once, and the XOR passes the CRC, so wrong data leaves as
       good. A page-bits write has the same effect.
     - High
     - A write count per descriptor, advanced by every write to it and, for
       all sixteen, by a page-bits write. The request samples its count at
       acceptance, and a count that has moved at rebuild entry is a stripe
       mismatch.
     - ``tb_rebuild_mismatch`` (descriptor and page-bits writes after
       acceptance), ``rbd_unit``
   * - R2
     - A cancel reaches the output unit at beat 100 of a peer transfer into
       slot 0. The output unit drops the killed word, and ``tvn_rbd`` waits
       for a last beat that never comes, so the slot is lost to every
       rebuild and every later request on the tag times out.
     - High
     - The output unit always finishes a transfer it has started, and
       ``tvn_rbd`` releases the slot at its last beat. The protocol model
       has the transfer and a next owner of the slot.
     - ``tb_rebuild_kill``, ``tb_rebuild_reset``, ``make model``,
       ``make test-formal-tvn_rbd``
   * - R3
     - Host word X asks for its grant while peer word P takes the free
       stream stage. X streams 256 cycles later than the guard allows, so a
       request granted just before its watchdog fires completes past its
       budget.
     - Medium
     - A peer transfer starts only when no host buffer has a grant request
       outstanding or granted.
     - ``tb_rebuild_grant``, ``out_unit``, ``tb_rebuild_latency_z512``
   * - R4
     - A page fails valley search and both soft tiers and is then rebuilt.
       Under the rule that a success above tier 0 writes its offsets, the
       failed offsets become the die's history for every later tier 0 read.
     - Medium
     - Only a request whose own page decoded at tiers 1 to 4 writes the
       history. Rebuilt, uncorrectable, erased, timed-out and cancelled
       requests never do, and peers never do.
     - ``tb_rebuild_history``, ``seq_unit``
   * - R5
     - Matching the request's die and block against up to 32 members of a
       16 x 32 member table, which is a RAM macro, is a search of a RAM.
     - Low
     - Each member is read once, as its peer read is issued, and a member
       equal to the request's die and block is skipped and counted. A count
       other than one ends the rebuild as a stripe mismatch before the
       rebuilt word is offered.
     - ``tb_rebuild_mismatch`` (two members lost, none lost), ``rbd_unit``

Protocol model
--------------

``make model`` runs the Murphi model of the request, cancel, timeout, commit
and tag-reuse protocol with the read tracker, at one tag, two read IDs, one
hard buffer and two generations. It checks one completion per request, no
stale data delivered, one owner of the hard buffer, and that the buffer, the
read IDs and the tag always come back. It leaves out reset, the cycle
budget's arithmetic, multi-read tiers and more than one tag. It found that a
cancel can reach a context between a commit request and its answer, so the
output unit may still hold a buffer after the completion has been delivered.
The design handles it through the refusal, and the next request on the tag
starts only once no unit is busy with it. ``STATUS.IDLE`` also waits for
every unit to release such work.

A second model follows the recovery sequencer's event pipeline cycle by cycle
over its context table, with two tags, the arbiter, the two stages, the kill
that wins over a write-back, and the read-issue path that reads the table. It
checks that every event reads the context left by the last write of its tag
and that a read is issued from the current context. It passes with the
sequencer's rule that an event waits while one of its tag is in stage 1, and
fails without that rule. Events are abstract (a step the context waits for,
or an event that must not write), and queues and budgets are left out.
