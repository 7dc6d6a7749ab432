Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was raised against the
plan later. Each row gives the failing case, its severity, the fix or the
reason for none, and the test or run that covers it. A test named here is a
``make test`` target unless the row says otherwise.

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
     - @R1@
   * - 2
     - A codeword waiting for its grant when the watchdog fires gets no
       answer, so its output buffer is never freed and both buffers, then the
       decoders and the flash stream, freeze.
     - High
     - Every grant request is answered with a grant or a refusal matched on
       tag and generation. The kill reaches the decoders and the output unit,
       and everything dropped releases its buffers.
     - @R2@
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
     - @R3@
   * - 4
     - A burst issued before a block reset arrives after it on a reused read
       ID and streams as the new request's data.
     - High
     - The scrambler seed takes die, page address and codeword index, so a
       misrouted page fails its CRC. The channel sequencer must be flushed
       with the block reset.
     - @R4@
   * - 5
     - A budget at or below G wraps the watchdog counter, and a budget of a
       few cycles is shorter than any timeout path.
     - Medium
     - The fire time is floored at acceptance. The budget field counts units
       of 64 cycles, so its smallest value covers the fixed timeout path.
     - @R5@
   * - 6
     - With read-to-write lag P, writes of layer L-1 land during the first
       reads of L+1, and a column in L-1 and L+1 but not L is read stale.
       The same happens across the iteration wrap and for banks.
     - High
     - The schedule generator works from a cycle model with P stated and
       checks every pending write two layers back, across the wrap, and
       every bank pairing. The iteration length comes from the ROM.
     - @R6@
   * - 7
     - Phase one writes a Q block and phase two reads one every cycle, which
       a single-port memory cannot serve.
     - High
     - Three Q banks selected by the layer count modulo three.
     - @R7@
   * - 8
     - 273 blocks cannot be split evenly between the two APP banks in every
       row.
     - Medium
     - Each row's even and odd counts differ by at most one. Idle cycles of
       the ROM are counted in the iteration length.
     - ``code_galois``, matrix construction checks
   * - 9
     - A soft decode preempted by hard iterations would stop at a point set
       by its remaining cycle budget, which the C model cannot predict.
     - Medium
     - Soft decodes stop at success, at their depth's iteration limit or on
       a kill. The cycle budget belongs to the watchdog alone.
     - @R9@
   * - 10
     - A hard codeword waits for two streams when a soft codeword takes the
       second output buffer.
     - Medium
     - A soft source takes a buffer only when the other is empty and no hard
       source waits, with the starvation rule of case 2 below.
     - @R10@
   * - 11
     - With 32 reads in flight and a 50 us read time the block delivers
       2.57 GB/s.
     - Medium
     - The throughput budget states the read-time bound, and the throughput
       test states the read time it uses.
     - @R11@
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
     - @S1@
   * - 2
     - Clean pages every 288 cycles keep one output buffer busy at all
       times, so a finished soft decode never finds the other buffer empty
       and times out.
     - High
     - Once a hard source has been admitted ahead of a waiting soft source,
       the soft source takes the next free buffer.
     - @S2@
   * - 3
     - The retry-budget rule sends a request to the uncorrectable tier when
       valley search does not fit, although the soft tiers would fit.
     - Medium
     - A tier that does not fit the remaining budget is skipped. Table retry
       uses as many entries as the budget allows.
     - @S3@
   * - 4
     - The scrambler seed needs a codeword index that no port carries.
     - High
     - The read command and the flash command carry a codeword index, kept
       in the context and used for the seed.
     - @S4@
   * - 5
     - After a read fault in a soft tier, the tier's other reads are merged
       into the next tier's buffer.
     - Medium
     - A failed multi-read tier sets the discard bits of its other reads and
       releases its buffer only after any burst being written ends. Soft
       tiers are not built in this release.
     - Not built yet
   * - 6
     - A flash command dropped by a kill before it is sent leaks its read ID.
     - High
     - A command whose read ID is allocated is always sent. Its burst is
       dropped on arrival.
     - ``make model`` (protocol model), @S6@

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
starts only once no unit is busy with it.
