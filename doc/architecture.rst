Microarchitecture
=================

The block is a set of units joined by SystemVerilog interfaces. Every transfer
between units is valid/ready unless noted, and every job or result carries its
tag and the generation of the context it belongs to. The shared types are in
``tvn_pkg`` and the base matrix in ``tvn_code_pkg``.

.. code-block:: text

   command --> ctx ------start------> seq --flash cmd--> channel sequencer
                |  ^ read IDs/outcome  |  ^                    |
                |  |                   |  | read done          | flash data
                |  +-------------------+  |                    v
                |     kill (all units)    +---------------- syn
                |                            hard buffers     |
                |                     job     v               |
                |                 seq ----> sched <-----------+
                |                            |  \ bypass source
                |                        map |   \
                |                            v    \
                |                          llr     \
                |                            |      v
                |                       load v     out --> output data
                |                           ms ---> out <--rebuilt---- rbd <--peer--> seq
                |                                    +----accumulate--->^
                | <------- commit / done ----------+
                +--> completion

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - Context manager
     - ``tvn_ctx``
     - Command intake, 32 contexts, generations, watchdogs, kill, commit
       grant, read tracker, completion queue and stream.
   * - Recovery sequencer
     - ``tvn_seq``
     - Ladder event engine over a 32-entry context table, retry table, flash
       command issue, the rebuild tier and its peer reads.
   * - Syndrome unit
     - ``tvn_syn``
     - Flash data front end, column assembly, syndrome and counts, routing
       of soft beats to the assembler and sweep figures to the tracker.
   * - Soft-read assembler
     - ``tvn_asm``
     - Two soft-read buffers, order-free merge of soft reads into 3-bit
       counts, column reads for the scheduler.
   * - Read-level tracker
     - ``tvn_trk``
     - Two sweep slots, valley search, per-die offset history. Built with
       ``EnableTracker``.
   * - Statistics
     - ``tvn_stats``
     - Saturating counters by tier, status, die and iteration count. Built
       with ``EnableStats``.
   * - Decoder scheduler
     - ``tvn_sched``
     - Hard codeword buffers, job queues, the bit-flipping decoder
       (``tvn_bf``), loads toward the min-sum core, zero-syndrome and
       bit-flipping output source, decode results.
   * - LLR mapper
     - ``tvn_llr``
     - LLR tables and column mapping.
   * - Min-sum core
     - ``tvn_ms``
     - Layered offset min-sum with two slots, readout.
   * - Output unit
     - ``tvn_out``
     - Source arbitration, descrambler, CRC, output buffers, commit, stream,
       accumulate transfer of clean peer words.
   * - Parity rebuild unit
     - ``tvn_rbd``
     - Stripe descriptors and write counts, two rebuild slots, member walk and
       peer read requests, accumulators, the rebuilt word.
   * - Write-path encoder
     - ``tvn_enc``
     - Write packet intake and length check, CRC, scrambler, row sums,
       parity solve, program packets and the write completion queue.
   * - Registers
     - ``tvn_regs``
     - APB slave, configuration, counters, interrupt, access to the stripe
       descriptors.

Unit interfaces
---------------

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Rules
   * - ``tvn_kill_if``
     - ctx, every unit holding work
     - ``valid`` is a one-cycle pulse naming a tag and generation that was
       cancelled or timed out. Every unit drops its work of that tag and
       generation and releases what it holds. There is no ready. Each unit
       returns ``busy``, one bit per tag that it still holds any work,
       buffer or result for, of any generation.
   * - ``tvn_start_if``
     - ctx to seq
     - Starts the ladder of a request, with its stripe enable and stripe
       index. The context manager sends it only when no unit is busy with the
       tag.
   * - ``tvn_read_alloc_if``
     - seq to ctx
     - ``valid`` asks for a read ID for a tag, generation, read kind and
       tier. ``ready`` with ``read_id`` grants one in the same cycle. The
       context manager counts the read for the request and records the
       tier. ``discard_valid`` sets the discard bit of one read ID.
   * - ``tvn_read_lookup_if``
     - syn to ctx
     - The tracker entry of ``id`` is returned in the same cycle.
       ``id`` is ``fdata_tid``, wired in ``tvn_top`` from the port, so the
       lookup spends none of its cycle in the syndrome unit. ``free_valid``
       frees a read ID at the last beat of its burst.
   * - ``tvn_read_done_if``
     - syn to seq
     - One event per burst that was not dropped, with its result and
       figures. For a clean or errored result the hard buffer is handed to
       the sequencer, which must submit a job for it. For other results
       the syndrome unit has already released the buffer.
   * - ``tvn_hard_buf_if``
     - syn to sched
     - Allocation of a free hard buffer at the first beat of a hard burst,
       column and syndrome-row writes, and release of a buffer whose burst
       is dropped.
   * - ``tvn_job_if``
     - seq to sched
     - Release, bypass or decode of a hard buffer. A job for a peer codeword
       carries the peer mark (valid, slot and member), which is clear on every
       other job.
   * - ``tvn_decode_result_if``
     - sched to seq
     - One result per decode job that was not killed, with the peer mark of
       the job.
   * - ``tvn_map_if``, ``tvn_llr_load_if``
     - sched to llr to ms
     - Columns 0 to 71 of one codeword in order, ``last`` on column 71.
   * - ``tvn_ms_ctrl_if``
     - sched and ms
     - ``slot_free`` tells which slot may take a start. The start of a job
       is taken for a free slot before its first load column, and the
       columns follow. The decode begins after the last column. A kill of
       the job's tag and generation after its start was taken drops the
       job: its remaining columns are still taken, the slot frees and no
       result is given. Every other decode gives a result, and a slot frees
       only after its result is taken. The peer mark of a start
       (``start_peer``) comes back with the result (``result_peer``).
   * - ``tvn_source_if``
     - sched, ms or rbd to out
     - A header, then information columns 0 to 63 with ``data_last`` and
       the corrected-bit count on column 63. A header is withdrawn only
       when a kill names its tag and generation. The header carries the peer
       mark. ``plain`` is set only on the rebuilt word from rbd, which is not
       descrambled.
   * - ``tvn_commit_if``
     - out and ctx
     - One request at a time. The context manager answers every request
       with a one-cycle ``rsp_valid`` within two cycles, granting it only
       to an active context of the same generation. ``done_valid`` marks
       the last output beat of a granted request.
   * - ``tvn_committed_if``
     - ctx to seq
     - ``valid`` is a one-cycle pulse in the cycle of a granting
       ``rsp_valid``, with the tag and generation of the granted request.
       There is no ready.
   * - ``tvn_crc_result_if``
     - out to seq
     - The CRC verdict of every codeword that was written into an output
       buffer, with the peer mark of its header.
   * - ``tvn_config_if``
     - regs to all
     - Configuration, and the idle flag from the context manager.
   * - ``tvn_table_if``
     - regs to seq, llr and stats
     - Register access to a table. ``read`` and ``write`` are one-cycle
       strobes driven from flops with ``addr`` and ``wdata``. Read data is
       valid in the cycle after the strobe.
   * - ``tvn_event_if``
     - units to regs
     - One-cycle event pulses for counters and the interrupt.
   * - ``tvn_soft_reserve_if``
     - seq to asm
     - ``valid`` asks for a soft buffer for a tag and generation, and
       ``ready`` grants one in the same cycle. ``release_valid`` frees a
       buffer of a failed tier, ignored unless the tag and generation own
       it.
   * - ``tvn_soft_write_if``
     - syn to asm
     - One beat of a soft burst a cycle, no backpressure. ``last`` marks the
       burst's end, with or without a beat.
   * - ``tvn_soft_read_if``
     - sched and asm
     - Column reads of a merged buffer, answered exactly two cycles after
       an accepted request. ``release_valid`` frees the buffer after its
       load, owner-checked.
   * - ``tvn_sweep_if``
     - seq and trk
     - Sweep slot reservation with the page type and centre offsets, the
       valley result (taking it frees the slot), and release of a failed
       tier's slot, owner-checked.
   * - ``tvn_sweep_figures_if``
     - syn to trk
     - The ones count and syndrome weight of one sweep burst, no
       backpressure.
   * - ``tvn_history_if``
     - seq and trk
     - Offset history lookup by die, answered the next cycle, and the write
       of a request whose own page passed its CRC at tiers 1 to 4 and whose
       output has been granted.
   * - ``tvn_stats_if``
     - ctx and sched to stats
     - One-cycle events of completions and decodes.
   * - ``tvn_write_report_if``
     - enc to regs
     - ``sent`` and ``length_error`` pulse for one cycle, the cycle after the
       last beat of a program packet is taken, which is the first cycle its
       completion waits in the queue. ``idle`` and ``waiting`` are the fields
       of ``WRITE_STATUS``.
   * - ``tvn_rbd_reserve_if``
     - seq to rbd
     - ``valid`` asks for a rebuild slot for a tag and generation, with the
       request's die, page address, page type and stripe index. ``ready``
       with ``grant`` gives the lowest free slot in the same cycle. A request
       whose tag and generation are killed in that cycle is refused. There is
       no release, because rbd frees its slots itself.
   * - ``tvn_peer_if``
     - rbd and seq
     - ``req_valid`` and ``req_ready`` carry one peer read of a member, with
       its die, page address and attempt. Attempt 0 reads at the history
       offsets of the peer's die, and attempt a at retry word a - 1 of the
       request's page type. A request with ``req_fail`` set ends a failed
       rebuild, and the sequencer completes it uncorrectable at tier 6. The
       sequencer takes and drops a request whose tag and generation are not
       in the rebuild tier. ``outcome_valid`` has no ready and reports a
       failed peer attempt, or an erased page with ``outcome_erased`` set.
       ``lookup_slot`` and ``lookup_member`` are answered with the member's
       die and page address in the next cycle.
   * - ``tvn_accumulate_if``
     - out to rbd
     - One 128-bit beat a cycle of a descrambled peer word that passed its
       CRC, with its tag, generation, slot and member, and ``last`` on beat
       K/128 - 1. There is no ready. A transfer that has started runs to its
       last beat.
   * - ``tvn_rbd_regs_if``
     - regs and rbd
     - Register access to the stripe descriptors and the page bits.
       ``member_read``, ``member_write``, ``count_write`` and
       ``page_bits_write`` are one-cycle strobes driven from flops with
       ``member_addr``, ``count_index`` and ``wdata``. Member read data is
       valid in the cycle after the strobe. The rebuild unit returns the
       member counts, write counts and page bits, and the busy bits of the
       descriptors and slots in use, from which the register block answers
       PSLVERR.
   * - ``tvn_accept_if``
     - ctx to rbd
     - A one-cycle pulse for every accepted read command, in the cycle after
       the command is taken, with its tag and ``stripe_index``. There is no
       ready.

Units as built
--------------

Context manager
~~~~~~~~~~~~~~~

Commands are decoded in one cycle. The context table holds the request
fields, the generation, tier and read count, and a watchdog deadline. A
free-running time counter is compared with each deadline, so the watchdogs
need no per-context counters. Budgets at or below G fire at acceptance. When
several terminal events reach one active context in the same cycle, the
commit grant wins, then the sequencer's outcome, then the timeout, then the
cancel. Kills and completions leave through one round-robin finish arbiter,
one a cycle, and a kill always precedes its completion. The completion queue
holds tags, and the completion beat is built from the context table when the
tag is popped.

The kill pulse is sent to eight units: the sequencer, the syndrome unit, the
scheduler, the min-sum core, the output unit, the soft-read assembler, the
read-level tracker and the rebuild unit. While any of them returns the busy
bit of a tag, a new request of that tag is not started and ``STATUS.IDLE``
stays low. The rebuild unit holds the bit of a tag while one of its slots is
owned by that tag, so a request on the tag of a cancelled, timed-out or failed
rebuild starts only once the slot has been released. The idle flag takes the
busy bits from a register and leaves the context manager from flops, which
lets the register block's read multiplexer and write refusal fit in their
cycle. This holds because a unit becomes busy only for a busy tag or with
work it or another unit held the cycle before. ``tvn_top_checker``, bound to
``tvn_top``, asserts that no unit is busy while the flag is set.

The request fields in the register file are 43 bits a tag, ``stripe_enable``
and ``stripe_index`` included, and the start request carries both to the
sequencer. The tag and ``stripe_index`` of an accepted read are also loaded
into a register at acceptance and sent on ``tvn_accept_if`` in the next
cycle, and the rebuild unit samples the write count of that descriptor for
the tag. A descriptor write moves its write count two cycles after its APB
access phase, so the sample holds every write accepted before the command's
cycle and none accepted after it. A write in the command's own cycle is not
in the sample, which the *Interface specification* leaves free.

The read tracker has one entry per read ID with the owner's tag and
generation, the read kind, the tier and the aux field. A lookup returns the
whole entry in the same cycle. A read is allocated a read ID only for an
active context of the same generation. Otherwise the ID is marked discard at
once and not counted. A discard request marks every valid entry of its tag
and generation, in the same way as a kill. A read allocated in the cycle of a
discard request of its own request is not marked, because it belongs to the
tier that follows.

A statistics event (``done_valid`` on ``tvn_stats_if``) is given in the cycle
after a completion beat is taken, with the die, status and tier of that
completion.

Every granted commit request is also reported to the sequencer on
``tvn_committed_if``, from the response flop and a register of the tag and
generation loaded when the request is taken. The sequencer needs it for the
history write, which must wait for the grant.

``reads_used`` counts every read allocated to the active context, the peer
reads of a rebuild included, and stays at 127 once it gets there. The tier of
a context is the highest tier of its allocated reads and of its outcome. A
peer read therefore records tier 5, and an uncorrectable outcome, which
carries tier 6, sets tier 6. In the cycle after a completion beat with status
OK and tier 5 is taken, together with the statistics event, the context
manager pulses ``rebuild_done``. In the cycle after it applies an outcome of
the sequencer with ``rebuild_failed`` set, it pulses ``rebuild_fail``. An
outcome that finds its request already ended by a grant, a cancel or a
timeout is dropped and not counted. It drives the other rebuild events low.


Recovery sequencer
~~~~~~~~~~~~~~~~~~

``tvn_seq`` runs the ladder of every request as an event engine over a
32-entry context table. Events from eight sources are arbitrated round-robin
into a two-stage pipeline: start, read done, decode result, CRC result, soft
buffer grant, sweep slot grant, sweep result and the rebuild source. The
rebuild source offers a rebuild slot grant when one is held, and otherwise the
peer request of ``tvn_rbd``. Stage 1 reads the context, and stage 2 decides in
``tvn_seq_ladder`` and writes the context back. An event waits while an event
of the same tag is in stage 1, because that one writes the table only at the
end of stage 2. Room in the job and outcome queues is reserved before an event
is admitted, so the pipeline never stalls, and one event can be taken every
cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tvn_seq``
     - The two stages, the context table, the job and outcome queues,
       history lookup, the peer outcome and busy bits.
   * - ``tvn_seq_arbiter``
     - Event sources, the round-robin grant and the record hold.
   * - ``tvn_seq_records``
     - The record file, one copy for each reader, and its write port.
   * - ``tvn_seq_ladder``
     - The stage 2 decision for every event kind, the skip rule, the rebuild
       tier and the job fields.
   * - ``tvn_seq_issue``
     - Per-tag read plans and the plan file, the pending peer read of each
       rebuild slot, the round-robin read pick, the read-ID request, the
       command forming stage and the flash command queue.
   * - ``tvn_seq_reserve``
     - One instance for soft buffers, one for sweep slots (only with
       ``EnableTracker``) and one for rebuild slots. The first two have a
       release line. ``tvn_rbd`` frees its rebuild slots itself.
   * - ``tvn_seq_retry_table``
     - The retry table in two register-file copies, one for register access
       and one for the flash command, and a written bit for each word.
   * - ``tvn_seq_job_queue``
     - Four jobs toward the scheduler, with the kill rewrite of queued jobs.
   * - ``tvn_seq_history``
     - Two owed history writes, a grant bit for each tag and the history
       write register.

Each tag has a context in flops and a record in a register file. The context
holds the state, the generation, the tier and retry entry, the count of reads of the tier that have arrived, the granted buffer
or slot and the valley valid bit, which are read and written by nearly every
event. In the rebuild tier the slot field holds the rebuild slot. The record
holds the fields that a request writes at its start, at its tier 0 and tier 1
reads and at its sweep result: die and page type, stripe enable and stripe
index, page address, codeword index and wordline group, the centre, the
offsets of the last table retry and the valley offsets. Records are 138 bits
in three 46-bit words, so that each copy fills three ``fakeregfile_32x46``
macros behind ``tvn_ram_1r1w``. The die, page type and stripe fields are
placed beside the page address in the top word.

.. list-table::
   :header-rows: 1

   * - Record copy
     - Read
     - Data used in
   * - Stage 2
     - In stage 1, with the event's tag
     - Stage 2, for the die and page type, job fields, history offsets, the
       valley write and the entry to tier 5
   * - Issue
     - At the read-ID grant, with the granted tag
     - The command forming stage
   * - Sweep (only with ``EnableTracker``)
     - Every cycle, with the pick, then with the request on offer
     - The sweep reservation request, for its page type and centre
   * - Rebuild
     - Every cycle, with the pick, then with the request on offer
     - The rebuild reservation request, for its die, page type, page address
       and stripe index

Every copy is written through one port. Stage 2 writes the whole record for
a start, and again with the new valley for a sweep result, from the copy it
read in stage 1. The history is looked up with the die of the read-ID request
on offer, so the registered answer reaches the command forming stage of the
granted read, and every history write before the grant is seen. The tier 0
command is formed with that answer, and its page-level offsets are written as
the request's centre one cycle after the forming stage, two cycles after the
grant. The retry word of a tier 1 command is written in the same way, and the
history write of a tier 1 success takes it from the record, so the retry
table has one lookup port besides the register access. Start and sweep result
events are held at the arbiter in the cycle a tier 0 or tier 1 read is
granted, because an event granted in that cycle would write the record in the
same cycle as the read's offsets. A read on offer without a free read ID does
not hold them. The valley is still zero when these offsets are written.
Without the tracker the centre is zero.

The retry table is held twice, each copy a ``fakeregfile_64x64`` behind
``tvn_ram_1r1w``, and every register write goes to both. One copy answers the
register access a cycle after the address, as the flops did before. The other
is read at the read-ID grant with the page type and entry of the granted read,
so its word reaches the command forming stage. A word that has not been
written since reset reads as its reset value, taken from a written bit for
each of the 56 words, so the table needs no reset sequence.

The plan file holds the fields of a tag's plan that are read only for the
picked tag (tier, buffer or slot, level and retry entry) with the die and
page type of the request, in one ``fakeregfile_32x46`` behind
``tvn_ram_1r1w``. It is read at the pick, and its word stays at the output
while the read is on offer, so the read-ID request, the history lookup and
the retry-table lookup take it without an added cycle. A start writes the
whole word with its first plan, and later plans keep the die and page type
through the write mask. The generation and kind of each plan stay in flops,
because the kill check and the step update need them at the pick. The offset
step of a soft or sweep read is formed in the request cycle from the step
index and the step sizes taken at the pick.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Held in
     - Reason
   * - Records
     - 32 x 138 bits
     - Register files, three ``fakeregfile_32x46`` for each of the stage 2
       and issue copies, the two words that hold the page type and the
       centre for the sweep copy and the top word for the rebuild copy
     - Each reader takes one tag a cycle and can read it a cycle ahead.
   * - Retry table
     - 56 x 32 bits
     - Two ``fakeregfile_64x64``
     - Both readers take one word a cycle and can read it a cycle ahead.
   * - Plan file
     - 32 x 17 bits
     - One ``fakeregfile_32x46``
     - The issue path reads one tag a cycle, at the pick, and uses the word
       from the next cycle.
   * - Contexts
     - 32 x 21 bits
     - Flops
     - Up to seven tags are read in one cycle (stage 1, the read being
       formed, the kill, the soft buffer request and the pick of each
       reservation), stage 2 and the kill write in the same cycle, and
       ``kill.busy`` looks at every state.
   * - Issue state of each tag
     - 32 x 31 bits
     - Flops
     - The generation and kind of the plan, the reads left and in flight, the sweep step and level and
       the budget of every tag change in one cycle for the pick, a read
       done, a new plan and a stop, and every tag's wish to read feeds the
       round-robin pick.
   * - Pending peer reads
     - 2 x 48 bits
     - Flops
     - Stage 2 loads one while the pick compares both owners with the
       picked tag and a kill or stop may drop it.
   * - Written bits of the retry table
     - 56 bits
     - Flops
     - They are cleared by reset.
   * - Owed history writes and grant bits
     - 2 x 51 bits and 32 bits
     - Flops
     - Both entries are compared with the grant notice and the kill in every
       cycle, and the grant bit of the loading tag is read in the same cycle.
   * - Queues, stage and request registers
     - The rest of the flops
     - Flops
     - Four flash commands, four jobs, four outcomes, the events in stage 1
       and 2, the offsets write, the peer outcome, the reservation requests
       and the nine-stage soft release line are small and change every cycle.

Synthesized alone behind a flat-port top with the unit constraints (the
synthesis and floorplan steps of the unit flow of ``make pnr``), the sequencer
has 26,545 cells, 3,517 flops, ten ``fakeregfile_32x46`` and two
``fakeregfile_64x64`` in 4,698 um2. Before the rebuild tier it had 3,512
flops and eight ``fakeregfile_32x46`` in 4,529 um2.

At the slow corner the worst path of the sequencer alone runs from
``sweep.result_tag`` through the arbiter to ``peer.req_ready`` with 195.0 ps
of slack, where the worst before the rebuild
tier was ``read_done.ready`` with 324 ps. Both are port-to-port paths under a
port budget of 30 % of the cycle at each end.

Read issue
^^^^^^^^^^

Stage 2 hands each tier to the issue path as a plan of one tag (read kind,
tier, buffer or slot, number of reads), registered one cycle later. The issue
path keeps for every tag the reads still to send, the reads in flight, the
sweep level and step or the soft read index, and the budget. A tag wants a
read while reads remain, or while a peer read of its rebuild slot is pending,
and fewer than 8 are in flight. The in-flight count rises at the pick and
falls when stage 2 takes a read done of the tag's tier, so it never reads
lower than the count of the interface. The budget starts at
1 + ``retry_budget`` and falls at every read-ID grant of the request's own
reads. Stage 2 sees it with a grant of the same cycle already taken off.

The pick computes the offset step of the read from the centre,
(i - floor(S/2)) ``SWEEP_STEP`` for a sweep read and (r - 1) ``SOFT2_STEP`` or
(r - 3) ``SOFT3_STEP`` for a soft read, and carries it with the read-ID
request. The command forming stage adds it to the centre, saturates every sum
to -128..127 and places the page levels on the read levels of the page type.
A soft tier uses the valley offsets as its centre when the sweep result was
taken. The ``aux`` of a read is given below. Other hard reads carry zero.

.. list-table::
   :header-rows: 1

   * - Read
     - ``aux.unit``
     - ``aux.level``
     - ``aux.step``
   * - Sweep read of page level l, step i
     - Sweep slot
     - l
     - i
   * - Soft read r of tier 3
     - Soft buffer
     - 0
     - r
   * - Soft read r of tier 4
     - Soft buffer
     - 1
     - r
   * - Peer read of member m
     - Rebuild slot
     - floor(m/16)
     - m mod 16

A read done is matched to the context by kind, buffer or slot, and for soft
reads by ``aux.level``. A burst of a failed tier that still reaches the
sequencer, because it was routed before its discard mark, is therefore
ignored even when the next soft tier of the request is gathering.

Reservations
^^^^^^^^^^^^

When stage 2 enters tier 2, 3, 4 or 5 it sets the tag's bit in the
reservation unit of that tier. A round-robin pick loads one request register,
which stays on offer until it is granted or its request is killed, so a
refused tag keeps its place. The next pick waits until the grant has been
taken by the event pipeline. The sweep request carries the page type and the
centre from the context. The rebuild request carries the die and page type
from the context and the page address and stripe index from the rebuild
record copy, and it waits for a slot as long as its watchdog allows. A soft
buffer or sweep slot grant that reaches stage 2 for a request that is no
longer waiting, for example one granted in the cycle of its kill, is released
at once. The owner check at the assembler or tracker makes this safe. A
rebuild slot granted that way is left to ``tvn_rbd``, which frees it on its
own kill port.

Sweep and soft tiers
^^^^^^^^^^^^^^^^^^^^

A sweep read done of ``ReadSwept`` and a soft read done of ``ReadMerged`` count
towards the tier. After the last soft read the job ``JobSoft`` is queued with
the buffer, depth ``DepthSoft2`` or ``DepthSoft3`` and the iteration limit of
the depth clamped to 1..20. The scheduler releases the buffer after the load.
After the last sweep read the context waits for the tracker's result. The
tracker sees the figures of a burst when its read done leaves the syndrome
unit, so its result can arrive before the last read done has been taken. The
result is then kept, and the valley read is planned with that last read done.
The valley read is a hard read of tier 2.

A read done with ``ReadFault`` or ``ReadBadLength`` fails a sweep or soft tier.
In the cycle of the decision, stage 2 stops the tag in the issue path, which
withdraws a read-ID request of the tag that has not been granted. One cycle
later the discard request goes out with the tag and generation, together with
the release of a sweep slot. The release of a soft buffer follows the discard
request by 8 cycles (``SoftReleaseDelay``). A burst whose first beat was
routed before the discard mark landed must by then have written a beat into
the buffer, so that the assembler holds the release until its last beat. This
relies on the syndrome unit writing the first beat of a soft burst no more
than 7 cycles after it decides the route. The ladder then moves on by the skip
rule.

Skip rule
^^^^^^^^^

After a failed attempt, stage 2 tries in order: the next retry entry (from
tiers 0 and 1, one read), tier 2 (from tiers 0 and 1 with the tracker,
L S + 1 reads), tier 3 (3 reads) and tier 4 (7 reads). The first that the
remaining budget pays for is taken. When none is left, a request whose record
has the stripe enable bit enters tier 5 while ``REBUILD_CONFIG.ENABLE`` is 1,
and every other request ends uncorrectable at tier 6. A read granted in the
cycle of a tier failure is counted, because it is sent.

Rebuild tier
^^^^^^^^^^^^

A request that enters tier 5 goes to ``CtxReserve`` with tier 5 and sets its
bit in the rebuild reservation. Its plan is loaded empty with tier 5, so the
tag is not a record writer while it rebuilds. The slot grant is offered on
the rebuild source of the arbiter, where it goes ahead of any peer request,
and stage 2 moves the context to ``CtxRebuild`` with the slot in its slot
field. ``tvn_rbd`` asks for the first peer read of a slot no earlier than the
cycle after the grant, so every peer request of the slot finds the context in
``CtxRebuild``. ``tvn_seq_checker`` asserts that no peer request of a tag is
offered in the cycle its reservation is granted.

A peer read request is taken only while its slot has room in the issue path,
which is one pending peer read for each slot, counting the peer reads in
stage 1 and 2. ``peer.req_ready`` stays low otherwise, while the end of a
failed rebuild needs no room. Stage 2 loads the request into the pending peer
read of the slot when the context is current, in ``CtxRebuild`` and holds that
slot, and drops it otherwise. A pending read makes its owner wanted in the
round-robin pick like a tag with reads left, under the same limit of 8 reads
in flight. When the owner is picked, the pending read of its slot becomes a
read-ID request of kind hard and tier 5 with ``aux = peer_aux(slot, member)``,
and the peer's die, page address and attempt go with it. The history is looked
up with the peer's die while the request is on offer, and at the grant the
retry-table copy is read at entry a - 1 of the request's page type. The
command forming stage takes the page type from the context, the codeword
index from the issue record copy, the die and page address from the peer read,
and the offsets from the history answer at attempt 0 or from the retry word at
attempt a. Peer reads do not spend the budget and write nothing into the
record. ``tvn_rbd`` keeps its own peer reads to 8 outstanding for each slot.

A hard read done of a context in ``CtxRebuild`` is a peer read when its
``aux.unit`` is the context's slot, since the request has no read of its own
in flight in tier 5. Stage 1 presents the slot and member of every read done
on ``peer.lookup_slot`` and ``peer.lookup_member``, and ``tvn_rbd`` answers the
member's die and page address in stage 2. The request stays in tier 5 after
every peer event. Peer outcomes are registered from stage 2 and sent a cycle
later without a ready.

.. list-table::
   :header-rows: 1

   * - Event of a peer in stage 2
     - Result
   * - Read done ``ReadClean``
     - ``JobBypass`` with ``peer = {1, slot, member}`` and the seed
       ``scrambler_seed(lookup_die, lookup_page_addr, cw_index)``
   * - Read done ``ReadErrors``
     - ``JobHard``, with the peer mark and seed as for ``ReadClean``
   * - Read done ``ReadErased``
     - Peer outcome with ``outcome_erased`` 1
   * - Read done ``ReadFault`` or ``ReadBadLength``
     - Peer outcome with ``outcome_erased`` 0
   * - Decode result with the peer mark, success 0
     - Peer outcome with ``outcome_erased`` 0
   * - CRC verdict with the peer mark, fail
     - Peer outcome with ``outcome_erased`` 0
   * - Decode success or CRC pass with the peer mark
     - None, the word goes to the output unit

A CRC verdict without the peer mark for a context in ``CtxRebuild`` is that of
the rebuilt word. A pass sets the context idle, and the output unit commits
the word. A fail completes the request uncorrectable at tier 6 with
``rebuild_failed`` set in its outcome. A request with ``req_fail`` from ``tvn_rbd`` completes
uncorrectable at tier 6 in stage 2, which stops the tag in the issue path so
that its pending peer read is dropped and an ungranted read-ID request of it
is withdrawn. Its outcome also carries ``rebuild_failed``, and the discard
request for its reads in flight follows one cycle later. The sequencer drives
no event. The context manager counts a failed rebuild when it applies the
outcome, because a cancel or timeout can still end the request first. Peer
jobs that were queued
before the failure are still sent, and ``tvn_rbd`` drops their words by its
owner check.

A kill of a request in tier 5 sets the context idle and drops its rebuild
reservation bit, its request on offer and its pending peer read, and
``tvn_rbd`` frees the slot on its own kill port.

History and kill
^^^^^^^^^^^^^^^^

A CRC pass at tiers 1 to 4 owes a history write of the offsets of the
delivering read: the retry word of the last tier 1 read, the valley offsets
for tier 2 and the soft centre for tiers 3 and 4. Stage 2 loads them, with the
tag, generation, die and page type, into one of two owed entries in
``tvn_seq_history``. An entry is written only after the context manager has
granted the request's output, and a kill of its tag and generation drops it,
so a request that is cancelled or times out after its CRC pass leaves the
history as it was. Nothing is owed without the tracker. Peer reads never write
the history, since their decode results and verdicts carry the peer mark, and
the pass of a rebuilt word does not write it either.

The output unit asks for the grant as soon as a word has passed, while its
verdict may still wait at the arbiter or sit in stage 1 or 2. The notice on
``tvn_committed_if`` therefore sets a grant bit of its tag, which the next
start of the tag clears, and an entry loaded while the bit is set is ready at
once. Otherwise the entry becomes ready when a notice with its tag and
generation arrives. Ready entries are written one a cycle, the lower entry
first, from a register toward the tracker. The write therefore reaches the
tracker 2 cycles after the notice, or 4 cycles after the verdict is taken when
the notice came first, and one cycle later when the other entry goes first.

A passed word holds one of the two output buffers until its grant, its refusal
or its kill, and an owed entry of a refused word stays until the kill that
follows the refusal, so two entries are enough for normal traffic. The
arbiter still holds the CRC source while the owed entries and the passing
verdicts in stage 1 and 2 would fill both entries, so that a load never finds
the table full.

The write is made before the completion is presented at both sizes, because
the verdict's wait at the arbiter is bounded. The job and outcome queues are
drained every cycle, so they never close the arbiter. The output unit fills
one buffer at a time over 64 columns, so the verdict ahead of a word's own was
pushed at least 65 cycles earlier and has been taken, and every owed entry of
an earlier word has been written or dropped by its kill. The CRC source
therefore has room, and the round robin takes the verdict within 14 cycles of
waiting. That figure includes the start and sweep holds, which move the
pointer back. Only the request's own decode result can still be offered with
the same tag, and holding the verdict behind it in stage 1 raises the wait to
26 cycles. Counted from the cycle P in which the output unit pushes the
verdict, the take comes by P + 27 and the write by P + 32. The earliest grant
is at P + 2, the first beat at P + 6 and the last at P + 5 + K/128, and the
completion is presented at P + 9 + K/128 at the earliest, which is 9 cycles
after the latest write at Z = 64 and 233 cycles after it at Z = 512.

``tvn_seq_checker`` asserts that every owed write comes from a pass at tiers
1 to 4 and finds a free entry, and that every history write belongs to a
request whose grant notice has been seen since its start and which has not
been killed. It also asserts that a notice names the current generation of an
active tag and that no kill of that generation follows it.

The sequencer unit test stands in for the context manager. Its notice follows
the offer of a passing verdict by 1 to 12 cycles, so that it comes before or
after the verdict is taken, and no request is killed after its notice. Every
history write must carry the offsets of its request and come in the two
cycles that its verdict and notice allow, and any other write fails the test.
The last run gives 400 requests notices up to 400 cycles late and kills
requests that wait for one. On seeds 1 to 3 of the build with the tracker it
dropped 26 to 31 owed writes by a kill, and the test fails on fewer than 10.
With the grant wait taken out of a copy of ``tvn_seq_history``, so that a pass
is written as soon as it is owed, each of these seeds fails in its first run
on the checker's assertion, and with the assertion also taken out on the
testbench's check of the first write.

A kill sets the context idle and drops the tag's plan, its reservation bits,
a request on offer and a pending peer read. The assembler, the tracker and
``tvn_rbd`` free what the request holds on their own kill ports, so the
sequencer sends no release for a kill. Queued hard jobs of the killed request
become releases of their hard buffer, and its queued soft jobs leave the queue
at the end of the kill cycle, because the assembler frees their buffer on the
same kill. Only releases are offered for a killed generation after its kill
cycle. ``kill.busy`` covers the context, events in the pipeline, plans,
pending peer reads, read-ID requests, commands being formed, offsets being
written to the record, reservation bits and requests, held grants, queued
jobs, owed history writes, the peer outcome being sent and releases still in
their delay.

Record hold
^^^^^^^^^^^

Tier 0 and tier 1 reads of other tags can be granted in nearly every cycle,
and each grant holds back a waiting start or sweep result. The arbiter
therefore counts the cycles that the start on offer, and separately the sweep
result on offer, has waited while the job and outcome queues had room. When a
count reaches ``StartHoldLimit`` (8 cycles, in ``tvn_seq_pkg``), that event is
held, and it is granted ahead of the round robin in the first cycle in which
no tier 0 or tier 1 read is granted and no event of its tag is in stage 1. A
held start goes before a held sweep result. The registered ``record_hold``
tells the issue path to pick no tier 0 or tier 1 hard read until the held
event has been granted. A read-ID request already on offer is not withdrawn,
so that one read can still be granted first. With eight sources a start can
lose seven grants to the round robin alone, and the limit lies above that,
so a start is held only after the record claim has been in its way.

The rebuild source takes part in the round robin like the other sources and
is never held. Its events write no record in stage 2, and the peer reads it
leads to are tier 5 reads, which claim no record port and are picked while
``record_hold`` is high. The held events are granted ahead of the round
robin, so the bounds below do not depend on the number of sources. A sweep
result never waits behind a peer event of its own tag, because a tag in tier
2 holds no rebuild slot.

The wait of an event runs from the first cycle it is on offer to the cycle of
its grant. While the job and outcome queues have room throughout, it is
bounded as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Wait bound
     - Made up of
   * - Start
     - 9 cycles (``StartWaitBound``)
     - 8 cycles to the hold and the grant of the read on offer. A start has no
       stage 1 wait, because its tag is free.
   * - Sweep result
     - 13 cycles (``SweepResultWaitBound``)
     - 8 cycles to the hold, the grant of the read on offer, one held start
       granted first and up to three cycles behind an event of its own tag in
       stage 1.

A start offered in cycle t is therefore granted by cycle t + 9, however dense
the retry traffic of other tags. For one held start ``record_hold`` stays high
for at most 2 cycles, and for one held sweep result for at most 6.
``tvn_seq_checker`` asserts both wait bounds. The sequencer unit test offers
starts beside table retries of other tags that are granted in about four
cycles out of five, and then again with a quarter of the requests going on to
rebuilds whose peer reads all fail, where the grants fall to about seven
cycles in ten. Every start there is granted within 9 cycles. On seeds 1 to 3
of the build with the tracker, 233 to 245 of the 300 starts were held in the
first run, and 77 to 167 in the run with rebuilds, in which 84 to 114 peer
requests were taken beside a waiting start. With the hold taken out of a copy
of the arbiter, the start bound assertion fails in each of the two runs on
every one of these seeds.

In the build with the tracker, the unit test then runs valley searches of at
most two tags beside requests that climb all eight table retries, with every
ready high and no kills. A second run of 600 requests sends 40 % of the table
retry requests on to rebuilds of up to two peers with one read each. The
record port is claimed in about three cycles out of four in the first run and
in about two out of three in the second. The testbench fails a sweep result
that waits past 13 cycles, a held sweep result that is passed over in a cycle
that its hold allows, and a run in which no sweep result is held or, with
rebuilds, no peer request is taken beside a waiting sweep result. On seeds 1
to 3, the first run offered 27 to 46 sweep results beside a record claim and
held 2 to 18 of them, and the run with rebuilds offered 65 to 68, held 3 to 9
and took 5 to 16 peer requests beside a waiting result. The longest wait was
10 cycles in both. On seeds 1 to 30 every run held at least 2, except the run
with rebuilds on seed 12, which held none and therefore fails. With only the
sweep-result branch of the held grant taken out of a copy of the arbiter,
seeds 1, 2, 4 and 5 fail on the passed-over check, and seed 3 passes.

At the top level, ``tb_sweep_wait`` measures both waits on the ``sweep`` and
``start`` interfaces of ``tvn_top`` at Z = 64. Six tags run valley searches
with two sweep steps, eight climb the retry table with one-beat reads, and
batches of fresh reads meet the sweep results. Its run had 80 sweep results
and 887 starts. The longest sweep result wait was 5 cycles and the longest
start wait 7 cycles. Of the sweep results, 28 lost at least one cycle to a
tier 0 or tier 1 grant and 45 were offered beside a start, but none waited
long enough to be held. At Z = 64 the syndrome unit took one hard beat in
eight cycles and one-beat bursts ended about 15 cycles apart, so the table
retries that follow their read dones were no denser than that. The longest
run of back-to-back tier 0 or tier 1 grants was 5 cycles. These runs followed
runs of starts, and the next starts waited behind them.

Unit test of the rebuild tier
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The sequencer unit test holds a model of the peer channel of ``tvn_rbd``. It
grants rebuild slots, reads one to eleven peers of a stripe in member order
with one member lost, retries a failed peer up to
1 + min(``PEER_RETRIES``, ``RETRY_ENTRIES``) attempts, and ends a rebuild with
``req_fail`` after an erased peer, a peer that used up its attempts, or a
stripe mismatch found at the grant or after some peer reads. After the last
peer passes its CRC it offers the rebuilt word's verdict without a peer mark.
It also offers peer requests of ended rebuilds, of requests outside their
rebuild and of the other slot, and every one of them must be taken and
dropped.

The test checks every peer flash command (the die and page address of the
peer, the page type and codeword index of the request, and the offsets from
the history of the peer's die or from retry word (page type, a - 1)), every
peer job (operation, peer mark and seed), each peer outcome to the cycle,
the ``rebuild_failed`` bit of every outcome, and the uncorrectable completions at
tier 6. The request's budget in the issue path must be the same at every peer
read as at its entry to tier 5, and a history write that no granted completion
at tiers 1 to 4 asked for fails the test. A rebuild reaches eight reads in
flight in the phase with up to eleven peers and slow flash.

Protocol model of the soft tiers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The request protocol model covers one tag with two generations, two read IDs,
one hard buffer and one soft buffer. It follows the hard read, one table
retry and two soft tiers of two reads each, with cancel and timeout at any
point, the discard of a failed soft tier, the release held by a burst in
progress, the scheduler's release after the load, and the reuse of the tag.
It checks that a soft burst is only written into a buffer owned by its own
request and tier, that a soft decode loads exactly the reads of its tier, and
that both buffers and the read IDs come back.

The model leaves out the following, which the unit tests and assertions
cover instead:

- Valley search, the sweep slot and the tracker result, and the history.
- The budget and the skip rule. The two soft tiers always fit.
- A second request competing for the soft buffer. Generations of one tag and
  the tiers of one request are the requests that collide.
- Timing. The route of a soft burst and its first write are one step, which
  the release delay of the sequencer provides in the RTL.
- Reads in flight beyond two, the order of arrival within a tier, and the
  counts themselves.

Protocol model of the rebuild slot
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The rebuild model (``model/tvn_rebuild.m``) follows two tags through the
rebuild tier at the smallest size where their requests meet: one rebuild
slot, a stripe of three members, two generations a tag, two peer attempts a
member and two peer reads in flight. A read on either tag may be cancelled or
time out at any point. The kill can fall while a peer read request is on
offer, while the slot waits for a failure to be taken, during an accumulate
transfer and while the rebuilt word moves into the output unit. The slot is
then taken by a new generation of the same tag or by the other tag, while
peer words and outcomes of the ended request are still on their way.

Each member is read from the descriptor in order, and either is found lost
or gets a peer read. A peer burst ends clean, faulted or erased, and a clean
one is decoded and CRC checked, so that it either waits for its accumulate
transfer or becomes a failed attempt. A failed attempt is read again at the
next attempt. An erased peer, a peer out of attempts, a mismatch at the slot
grant and a lost count other than one end the rebuild with ``req_fail``. The
rebuilt word is offered after the last peer word, taken into the output unit
column by column, CRC checked and committed.

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - Every request that owns the slot in the sequencer owns it in
       ``tvn_rbd``, until its rebuilt word is in the output unit.
     - Invariant
   * - An accumulate transfer into the slot belongs to the slot's owner, from
       its first beat to its last, and no word of another request is written.
     - Invariant
   * - The accumulated count equals the members whose word has been taken.
     - Invariant
   * - The rebuilt word is offered only with exactly M - 1 peer words
       accumulated and every member read.
     - Assertion
   * - An outcome or a peer word of the owner names a member with a read
       outstanding.
     - Assertion
   * - A request starts only while its tag holds no slot, and a slot is never
       granted while a peer request of its new owner is already on offer.
     - Assertion
   * - Every request gets exactly one completion, with data only when OK, and
       streamed data belongs to the current generation.
     - Assertion
   * - A commit grant never finds a peer transfer in the stream stage.
     - Assertion
   * - The slot is free whenever no unit holds work of any tag.
     - Invariant
   * - The slot always comes back, and firmware can always issue a new read on
       both tags.
     - Liveness

Covers show that a kill meets a transfer into the slot, that a stale transfer
and a stale outcome arrive while the other tag owns the slot, that a failed
rebuild waits for its transfer, that a retry and a rebuilt stream happen, that
a peer request of an ended request stays on offer and that a peer transfer
waits behind a commit request. The model has about 2.4 million states and
runs in about a minute on two threads (``make model``).

The model lets a kill leave a peer read request on offer until the sequencer
drops it, which includes the case in which ``tvn_rbd`` withdraws the request
at the kill. No peer request of a tag may then stay on offer once the tag's
busy bit has fallen. Otherwise a new generation of the tag can take the slot
while the old request is still on offer, and once the generation has wrapped
the sequencer takes that request as the new owner's. ``tvn_rbd`` keeps this
rule by withdrawing the request in the cycle after the kill. ``busy`` falls
in that cycle at the earliest, after a kill at entry or during the offer of
the rebuilt word, and one cycle later after a kill while peers are read or
while the slot has failed, because the slot then holds for a cycle.

A failed rebuild releases its slot only after ``req_fail`` has been taken and
no transfer into the slot is in progress. A release while ``req_fail`` is
only on offer would let another request take the slot while the first is
still in the rebuild tier of the sequencer.

Units that see the kill may drop a peer word of the ended request before its
transfer, and units that miss it pass the word on, so the model lets any peer
word of a request that is no longer active go either way. In the model,
bursts in flight are marked discard on a kill and on ``req_fail``, as the read
tracker of the context manager marks them on a kill and on the discard
request that follows ``req_fail``.

The owner check of ``tvn_rbd`` compares tag and generation. With the start
rule in place the generation compare adds nothing in the model, because no
new generation of a tag starts while a word of the old one is in the block.
Without the start rule the generation compare alone is not enough, because a
generation wraps after two requests in the model and after sixteen in the
block.

The model leaves out the following, which the unit tests, the assertions and
the top-level rebuild tests cover instead:

- The ladder before tier 5. A request starts and asks for the slot at once.
- The second slot and the member lookup. The seed of a peer read does not
  affect the slot protocol.
- Host words of other tags. The rebuilt word is the only word that asks for
  a commit grant.
- Timing. A transfer is its first and its last beat, and the columns of the
  rebuilt word are one step. The testbench checks the release bound after a
  kill (*Interface specification*, Rebuild outcomes where requests meet),
  except while the rebuilt word is moving.
- More than two peer reads in flight, the limit of eight outstanding and the
  register writes that make a stripe mismatch at entry.


Syndrome unit
~~~~~~~~~~~~~

The syndrome unit has three parts. The front end (``tvn_syn``) takes the
flash beats, looks up the read tracker at the first beat of each burst and
routes the burst by the entry's kind. The route is held to the burst's
``fdata_tlast``. The block engine (``tvn_block_engine``, one of the shared
modules below) assembles columns, writes them to the hard buffer and
accumulates the syndrome. The scan
(``tvn_syn_scan``) counts the ones of the burst, writes the syndrome rows to
the buffer, adds up the syndrome weight and gives the verdict.

.. list-table::
   :header-rows: 1

   * - Route
     - Taken at the first beat when the entry is
     - Beats go to
     - At the end of the burst
   * - Hard
     - valid, not discard, kind hard
     - hard buffer and block engine
     - ``read_done`` with the verdict
   * - Sweep
     - valid, not discard, kind sweep
     - block engine only
     - ``read_done`` with ``ReadSwept`` and one figures event
   * - Soft
     - valid, not discard, kind soft
     - soft write port
     - ``read_done`` with ``ReadMerged``
   * - Drop
     - valid and discard, or a soft or sweep read killed in that cycle
     - nowhere
     - read ID freed
   * - Unknown
     - not valid
     - nowhere
     - ``unknown_id`` event

A hard burst is assembled into columns, which are written to the hard buffer.
Each block then goes through a two-stage Z-wide rotator into the syndrome
accumulator. At the end of a burst the syndrome rows are copied out, so the
next burst accumulates while they are written to the buffer and counted. Only
one ended burst may wait for its verdict to be taken. A burst that is both
faulted and of the wrong length reports a fault and raises both events. A
hard read killed at its first beat still takes a buffer, which is released
when the burst ends.

A sweep burst takes the same path with no buffer, so it has no allocation,
no column writes and no syndrome rows. The ones count is taken over beats 0
to N/128 - 1, two cycles behind the beats, and the zero count of a hard read
is N minus its ones count. Erased-page detection applies to hard reads only.
The figures event is a one-cycle pulse in the first cycle that the burst's
``read_done`` is presented.

Each soft beat with an index below N/128 is sent on ``tvn_soft_write_if`` one
cycle after it is taken, with the buffer from ``aux.unit`` and the beat
index. ``last`` is raised for the ``fdata_tlast`` beat, alone when that beat's
index is N/128 or more. Once a soft burst is routed, every beat up to its
``fdata_tlast`` is sent even when its read is discarded or its request is
killed meanwhile, so the assembler always sees ``last``. ``fdata_tready``
never waits on the assembler or the tracker. The only stall of a soft burst
is at its ``fdata_tlast`` beat, while the end of the previous soft burst still
waits for the ``read_done`` register.

A soft or sweep burst whose read is discard at its ``fdata_tlast``, or whose
request is killed before its ``read_done`` is loaded, gives neither
``read_done`` nor figures. A discarded read no longer counts toward the
request's reads in flight, and a late merged result could otherwise be
counted toward the next tier, which may use the same soft buffer. A hard
burst discarded after its first beat is still reported.

The scan's verdict and the soft burst ends share the ``read_done`` register.
The verdict is loaded first, and a waiting soft end takes the next free cycle.
The unit's busy bit of a tag is held by a burst in progress, a hard first beat
waiting for a buffer, an ended burst waiting for its end token, the scan, a
waiting soft end, a presented ``read_done``, and for one cycle after a buffer
release.

LLR mapper
~~~~~~~~~~

The LLR tables are held in two copies of a one-read one-write memory, one for
register reads and one for mapping, with a valid bit per word so that words
never written read their reset value. The valid bits are flops with a single
read port. A register read takes that port in its strobe cycle, and the map
port is not ready in that cycle. The map copy is read once per column, on
acceptance, and its read data is used until the column moves on, because the
memory wrapper holds its read data until the next read.

Soft-read assembler
~~~~~~~~~~~~~~~~~~~

``tvn_asm`` holds two soft buffers. Each buffer keeps a 3-bit count for every
one of the N = 72 Z cells of a codeword and is split into Z / 128 banks (one
bank at Z = 64). A bank word holds the 128 counts of one flash beat, so beat j
lives in bank j mod (Z / 128) at address j / (Z / 128). Every bank is a
one-read one-write memory behind ``tvn_ram_1r1w``, because the single-port
``fakeram7`` macros cannot read and write a word in the same cycle.

A beat is merged in three stages. The fetch stage registers the beat and reads
its word, the merge stage adds each data bit to its cell and holds the count at
7, and the store stage writes the word back. One beat is taken every cycle with
no stall, in any order and with the same beat index in consecutive cycles. The
read in the fetch stage misses the writes of the two beats ahead of it, so the
merge stage takes the word from the store register or from a retired register
that holds the last written word when the beat index matches.

A valid bit per beat word and buffer is cleared when the buffer is granted and
set when a beat of that word is taken. A word whose bit is clear reads as zero
counts in the merge and in the column read, so a new owner needs no clearing
pass.

A column read drives the memory address in the cycle of the request. At
Z >= 128 column c is address c of every bank of the buffer, and at Z = 64 one
word holds two columns and the half is selected after the read. The response
is registered and appears exactly two cycles after the request. The request
waits while a beat of the same buffer is in the fetch, merge or store stage,
so a read always returns every beat written before its request cycle. Reads of
one buffer never wait for writes to the other, which lets the scheduler load
one buffer while the next soft tier merges into the other.

The lowest free buffer is granted in the cycle of the reservation. A release
from the scheduler, from the sequencer or by a kill takes effect only when its
tag and generation match the owner. When the buffer has a burst in progress,
the release waits for that burst's last, which also covers a first beat that
arrives in the cycle of the release. Beats still in the pipeline when their
buffer is granted again are dropped, because their counts belong to the
previous owner. Every beat carries the tag, generation and tier of the
reservation its read was issued for, and only beats that match the owner are
merged. A late burst of a failed tier is routed before its discard bit is
set, and its buffer may meanwhile have been granted to the next tier of the
same request, so the tier is part of the match. Beats for a free buffer, and
beats with an index of BeatCount or more, are never written. A reservation in
the cycle of a kill of its own tag and generation is refused, because the
kill would find no owner to release. ``kill.busy`` is high for every tag that owns a
buffer. Reset frees both buffers and clears every valid bit.

Decoder scheduler
~~~~~~~~~~~~~~~~~

Each hard buffer has its own codeword store, one single-port RAM wrapper
instance, so the syndrome unit can fill one buffer while a load and a bypass
read two others. The syndrome rows of all four buffers share one 1R1W array of
32 rows. The syndrome unit writes it and only the bit-flipping decoder reads
it, so the array needs no arbitration, and at Z = 512 its 16,384 bits are
placed in macros. The lowest free buffer is allocated first, and a buffer
freed in one cycle can be allocated in the next. Hard jobs wait in age order,
and with ``EnableBitFlip`` set each one goes through the bit-flipping decoder
before it may queue for the min-sum core. Soft jobs are held in two entries, one per soft buffer, also
in age order. The bypass source (``tvn_sched_bypass``) has a separate column
reader, so a bypass and a load can run at once.

Loads toward the min-sum core are run by ``tvn_sched_load``, which owns the
map port. A load is picked when the slot it needs is free. Hard jobs go to
slot H and soft jobs to slot S, and a hard job is picked ahead of a soft one.
The start is offered on ``tvn_ms_ctrl_if`` in the cycle after the pick, and
the columns follow once the core has taken it. Columns 0 to 71 are sent in
order with the depth, page type and wordline group of the job. A hard load
reads the codeword store through a reader with a three-entry skid buffer. A
soft load reads the column port of the assembler through a reader with a
four-entry skid buffer, which covers the two-cycle response latency at one
column a cycle. The hard buffer is freed with the last column. The soft buffer
is released in the cycle after the last column, with the tag and generation
of the job as owner.

A hard codeword does not wait behind a soft decode. The core takes slot S off
the datapath at its next iteration boundary, and the hard load can proceed at
once because slot H is separate. The one wait is a soft load that already
holds the map port, which runs to its end first. That costs a hard job at most
72 column cycles, plus any cycles in which the LLR mapper holds ``ready``
low. A soft load is not picked in a cycle when a live hard job is queued and
slot H is free.

A kill that reaches a job before its start is taken drops the job at once.
The start is withdrawn in the kill cycle itself, so the core cannot start a
killed job, and a queued hard buffer is freed. A kill after the start has been
taken is handled by the core, which drops the job and gives no result. The
scheduler still sends the remaining columns, because the core takes all 72
columns of a started load, and then frees the hard buffer or releases the soft
buffer as usual. The release of a killed soft job names an owner that the
assembler no longer holds, so the assembler ignores it.

All min-sum results are forwarded to the sequencer. A result from slot S
carries ``soft_job`` set, and its codeword leaves through the soft source of
the core. Successful bit-flipping results are forwarded with ``soft_job``
clear, ahead of a waiting min-sum result.

A job's peer mark is kept in the record of its hard buffer beside the tag,
generation and seed. It goes out with the bypass header, with
``start_peer`` when a hard load starts on ``tvn_ms_ctrl_if``, and with the
decode result of a bit-flipping success, which takes it from the record of
the flipped buffer. Min-sum results carry the mark that the core returns in
``result_peer``. A soft load always starts with a zero mark, and ``plain`` is
clear on the bypass header. A peer job is otherwise handled as any hard job.

The bit-flipping pass cap is taken from ``bf_pass_cap`` in BF_CONFIG, clamped
to 1 to 8, registered, and latched by the decoder at each start. The
statistics port carries a ``bf_valid`` event with the pass count for each
bit-flipping decode that ends without a kill, and an ``ms_valid`` event with
the iteration count for each min-sum result that the scheduler takes. Both
events follow their handshakes by one cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tvn_sched``
     - Buffer ownership and states, job intake, the hard, bypass and
       bit-flipping queues in age order, decode results, statistics events,
       busy bits.
   * - ``tvn_sched_store``
     - The codeword store of each buffer with its port selection, the shared
       syndrome array, and the bypass data xored with the flip mask.
   * - ``tvn_sched_flip``
     - The bit-flipping decoder, its result handshake, the return of mask
       sets, and the pass cap.
   * - ``tvn_sched_load``
     - Loads toward the min-sum core, the start on ``tvn_ms_ctrl_if`` and the
       soft buffer release.
   * - ``tvn_sched_soft_queue``
     - The two soft jobs.
   * - ``tvn_sched_bypass``
     - The bypass source.
   * - ``tvn_sched_reader``
     - A column reader with its skid buffer, used for hard loads, soft loads
       and the bypass.


Bit-flipping decoder
~~~~~~~~~~~~~~~~~~~~

``tvn_bf`` sits inside the scheduler when ``EnableBitFlip`` is set, and every
hard decode goes to it first. It loads the 8 Z syndrome bits of the read from
the shared syndrome array and never reads the codeword itself, because its
score needs only whether a bit has flipped, which the flip mask holds. A
column is decided in stage 1 and its flips land in the syndrome at the end of
stage 3, so they are seen exactly D = 4 decided columns later. Each pass takes
75 cycles, three of them spent counting the syndrome weight. The parity solve
rotates the residue by the weight-3 column's shift and runs the dual-diagonal
chain one column a cycle. Two flip-mask sets let the readout of one codeword
overlap the decode of the next. A success is offered on the bypass source
with each column xored with its mask column, and the mask set is released
after the readout. A failure sends the buffer on to the min-sum core
unchanged. The decoder carries no peer mark, because the scheduler reads it
from the buffer record both for the decode result and for the bypass header.

Slot k of a column holds its k-th block in row order, so each slot selects
only among the rows that it can hold in the base matrix (seven, seven, six and
four rows for slots 0 to 3), and a row takes landing flips only from those
slots. Four rotators bring the rows into lane order and four more take the
flips back. Each rotator has one 2:1 mux stage per bit of the shift, with a
register after the low half of the bits. A bit flips when its count u of
unsatisfied checks satisfies 2u - w + 1 >= T with its mask bit set, or
2u - w - 1 >= T with it clear (w the column weight, T the threshold in
force). Both bounds on u are worked out once for the column at issue, so each
lane only compares its count.

A mask column that the decode has not yet written reads as zero. The first
pass writes the columns in order, and every later write lands on a column
already written, so each set keeps a count of written columns instead of a
flag per column. The checker asserts that every write stays within that
prefix.

Min-sum core
~~~~~~~~~~~~

Each of the Z lanes holds one check of the layer. A channel LLR enters the
APP domain shifted left by two bits, so APP values are 8 bits (+-127),
messages are a sign and a 5-bit magnitude, and the 2-bit offset counts in
quarter channel steps. Per slot at Z = 512 the APP store holds 294,912 bits,
the edge signs 140,288 (two banks of 137 words) and the channel signs 36,864.
The layer minima (a 6-bit position and two magnitudes for each row and lane,
65,536 bits a slot) of both slots are kept in one store, and the Q buffer of
three regions of 35 words of 9 Z bits is also shared by both slots.

The parameter check of the core accepts Z only as a power of two from 8 to
512. The core takes each shift of the Z = 512 matrix modulo Z by keeping its
low log2 Z bits, which is exact only for a power of two, and it does not
elaborate below 8 (the rotator has no shift copy) or above 512 (the 9-bit
shift of the schedule ROM is too narrow).

The read-to-write lag P is 42 cycles. The schedule ROM orders the 273 blocks
of an iteration into 314 cycles, 41 of them idle, so that no column is read
while a write of it is pending (two layers back and across the iteration
wrap) and the APP, edge-sign and Q-buffer accesses of a cycle never meet in
one bank. ``scripts/gen_schedule.py`` checks this by replaying the ROM through
its cycle model, and the core refuses to elaborate when its own lag differs
from the ROM's. Only the edge-sign banks depend on the bank rule, because
the APP store and the Q buffer each have a read and a write port. The
longest register-to-register path of a lane is the two-minimum update after
the Q subtraction, 1.06 ns in the slow RVT corner for the datapath synthesized
alone at Z = 8 (ideal clock, no wires). Each rotator is a shifter whose levels
take two shift bits each and pick one of four lanes by a one-hot select, and
the last bit of a half that has an odd count takes a 2:1 level. The selects
are decoded into the shift copies, so a 4:1 level maps to two AND-OR cells a
bit. The low half of the shift bits lies before the rotator's middle register
and the high half after it, so at Z = 512 three levels (two 4:1 and one 2:1)
lie in front of the Q subtraction.

The layer minima of the two layers in flight are read in full every cycle, so
they are held in two registers (latest and previous) instead of the store.
When the last block of a layer leaves R3, the latest result moves into the
previous register and the new one is loaded. Layers end in alternating
parity, so the block in W1 finds its layer in the latest register when its
parity equals that of the last layer written, which every control copy keeps
in a flag, and in the previous register otherwise. A layer cut short by a
kill or a halt writes no result, and every write of its blocks is dropped.

The readout sends parity columns 64 to 71 first so that the corrected-bit
count is complete with column 63. Once the output unit
has taken a readout's header, the readout runs to its last column even after
a kill.

A slot takes the start of a job only while it is free, and its load columns
are accepted from the cycle after the start. A column offered together with
the start is therefore taken one cycle later. The tag, generation, seed and
iteration limit are kept at the start, and the decode state of the slot is
cleared when the last column arrives, which is also when the decode may
begin. A kill of the job's tag and generation in the start cycle or during the
load moves the slot to a discarding state in which the remaining columns are
taken and dropped, and the slot frees at the last one. The tag stays busy on
the kill interface until then.

The peer mark of a start is kept per slot with the tag and seed. It is
returned in ``result_peer`` and in the header of the slot's readout, and
``plain`` is clear on both sources. Slot S is only started with a zero mark,
which the checker asserts.

Stores
^^^^^^

Every store of the core is placed behind the common wrappers (``tvn_ram_sp``
and ``tvn_ram_1r1w``) with their ``RegisteredInputs`` option set. A wrapper
then takes each access one cycle before the macros see it and registers the
enables and addresses in front of the macros, with one copy of these
registers for every ``TilesPerCopy`` (eight) tiles, and a store deeper than
one tile keeps its row select in a copy per tile. Write data must come
straight from a register. No macro pin of the core is therefore driven
through logic, and no flop drives more than eight macros. Read data arrives
one cycle after the registered access, which is the cycle in which the block
pipeline expects it. The option is off by default, and the other units'
stores are built as before.

.. list-table::
   :header-rows: 1

   * - Store
     - Words x bits at Z = 512
     - Macros at Z = 512 (Z = 64)
     - Read
     - Write
   * - APP, per slot
     - 72 x 4,096
     - 64 (8) ``fakeregfile_128x64``
     - block in R0, or the readout
     - block in W4, or a load
   * - Edge signs, per slot
     - 2 banks of 137 x 512
     - 2 ``fakeram7_256x256`` a bank (2 ``fakeram7_128x64``)
     - block in R0
     - block in W4
   * - Channel signs, per slot
     - 72 x 512
     - 8 (1) ``fakeram7_128x64``
     - readout
     - load
   * - Layer minima, both slots
     - 16 x 8,192
     - 179 (23) ``fakeregfile_32x46``
     - first block of a layer in R0
     - last block of a layer in R4
   * - Q buffer, both slots
     - 105 x 4,608
     - 72 (9) ``fakeregfile_128x64``
     - block in W1
     - block in R3
   * - Phase-two delay
     - 64 x 41
     - 1 ``fakeregfile_64x64``
     - every cycle
     - every cycle

Each access is formed from the block one stage earlier than the one that makes
it. The control unit gives the block that it issues in the next cycle
(``issue_next``) and the halt of the next cycle (``halt_write_next``). Writes
are formed from the block in W3, the Q write from R2 and the Q read from the
delay-line entry ahead of W1. The readout registers its column read and forms
it from its next state, column index, stage bits and FIFO count. A load is
written one cycle after its handshake from registers of its data. The slot is
loading then, so no other access of the slot can meet it.

The two slots share one layer-minimum store of 16 words, addressed by slot
and row, which halves its macros. This is possible because only the issued
block reads the store (the first block of a layer, in R0) and only the block
in R4 writes it (the last block of a layer), and the block pipeline carries at
most one block a cycle, of either slot. The store therefore sees at most one
read and one write in a cycle, which a one-read one-write tile takes. The
write data is the latest layer-minimum register, which holds the layer result
in R4, so no select lies in front of the macros.

The APP store has one read and one write port instead of two single-port
banks. Decode reads and the readout share the read port, and decode writes
and loads share the write port. Neither pair meets in one slot. One register
per slot holds the write data of a decode write or a load, selected by copies
of a signal (``write_soon``) formed from the block in W2. The Q buffer keeps
its three regions in one store addressed by region and position, and the
phase-two delay keeps its valid bits in flops and the rest of each block in a
register file written every cycle and read 35 entries behind the write.

Reset clears the valid bit of every stage of the block pipeline, the issued
block included, and the pointer of the phase-two delay, so a reset of any
length drops every block in flight and none is written back after it. The
register file wrapper clears its registered write enable as well, so the write
of the first cycle after a reset is lost. This is harmless because the block
issued in that cycle is not valid. The checker compares every block that
leaves the delay with a copy of the issued blocks delayed in flops.

Register copies
^^^^^^^^^^^^^^^

Control registers that fan out across the lanes are kept in copies, each
serving a group of lanes. Every copy is a ``tvn_keep_copy`` instance of its
own, whose flops carry the ``keep`` attribute, because Yosys merges identical
flops otherwise.
Without it the R1 to R3 block registers, which equal the first stages of a
flop delay line, merge into them, and single bits drive the controls of every
lane. Copies that would be loaded straight from one register, the slot and
edge bank selects, take it from sources instead, one for every 32 copies
(``CopiesPerSource``), each loaded from the access one cycle earlier so that
the copies keep their timing. The other copies are loaded through their
reset gate or a select decoder, whose output the layout buffers.

.. list-table::
   :header-rows: 1

   * - Registers
     - Lanes a copy
     - Copies at Z = 512
     - Taken from
   * - Lane controls (``read_first``, ``read_fresh``, ``layer_write``,
       ``message_parity``) and the parity of the latest layer-minimum
       register
     - 4
     - 128
     - block in R0, R2 and the delay-line output
   * - Enable and first-block select of the running minimum in R3
       (``valid``, ``first``)
     - 2
     - 256
     - block in R2
   * - Block positions in R1, R3 and W1
     - 16
     - 32
     - the same blocks
   * - Rotator selects, low and high levels
     - 8
     - 64 per rotator
     - block in R0, shift of the block in W1
   * - Slot select of the APP and edge reads
     - 4
     - 128
     - 4 sources, from the block issued next
   * - Edge bank select
     - 4
     - 128 per slot
     - 4 sources a slot, from the access of the next cycle
   * - APP write-data select
     - 4
     - 128 per slot
     - block in W2
   * - Macro enables and addresses
     - 8 tiles
     - 1 per 8 tiles
     - the wrappers

Two other registers are copied for the logic that they select. The schedule
ROM is read through two copies of its index, one for the valid, first, last,
row, column and position fields and one for the shift and edge address, so
each copy decodes about half of the ROM. Each readout's beat FIFO
(``tvn_fifo`` with ``BitsPerHeadCopy`` set to 32) keeps a copy of its head
pointer for every 32 bits of a beat, 17 copies at Z = 512, and each copy
selects its own slice of the entry.

At Z = 8 the core has fewer lanes than one position copy serves, so the
datapath keeps a single position copy for all eight lanes. Yosys writes the
same netlist for the datapath alone at Z = 16, 32 and 64 with this rule as
without it. The unit test at Z = 8 (``make test-ms_z8``) compares the core
bit-exactly with the C model, as at the larger sizes.

The load of each flop is counted by ``make ms-loads`` (``MS_LOADS_Z``, 128 by
default), a Yosys synthesis of the core alone (``read_slang``,
``synth -flatten``, macros as black boxes), as the number of cell inputs and
ports on its output. At Z = 128 the core has 21,047 flops, of which three
drive more than 64 loads: the ROM index copy that also serves as the index
(66) and two of the per-tile row selects of the edge banks (128, the others
64). The row selects exist only while an edge bank is more than one tile
deep, as at Z = 64 and 128, and at Z = 512 a bank is one row of
``fakeram7_256x256`` tiles. A lane control copy drives at most 64 loads and
a running-minimum copy 44. No load grows with Z, because a source serves at
most 32 copies (33 loads) and a head copy of a beat FIFO selects 32 bits (64
loads). The count has not been run at Z = 512. Before the copies of this
section were added, the count at Z = 128 gave 22,732 flops, 138 of them over
64 loads, the most 290 on the head pointer of each beat FIFO.

Synthesized alone at Z = 64 (the unit flow of ``make pnr``, synthesis step
only), the core has 71,663 standard cells and 59 macros, against 82,085
cells before the rotators took 4:1 levels, the layer minima moved into the
latest and previous registers and the copies above were added, and 95,830 cells and 91 macros for the core before the
registered stores, all by the same flow. In the unit netlist every enable pin
of a macro is driven by a flop, no enable or address flop drives more than
eight macros, and all copies of the lane controls, positions and selects are
present.


Read-level tracker
~~~~~~~~~~~~~~~~~~

``tvn_trk`` is built when ``EnableTracker`` is set. It holds two sweep slots
for the valley-search tier and the per-die offset history used by every hard
read at tier 0 and by the first attempt of every peer read.

.. list-table::
   :header-rows: 1

   * - Port
     - Interface
     - Use
   * - ``sweep``
     - ``tvn_sweep_if.tracker``
     - Slot reserve, valley result, release by the sequencer.
   * - ``figures``
     - ``tvn_sweep_figures_if.tracker``
     - Ones count and syndrome weight of each sweep burst.
   * - ``history``
     - ``tvn_history_if.tracker``
     - History lookup and write.
   * - ``kill``
     - ``tvn_kill_if.unit``
     - Kill of a tag and generation, ``busy`` of tags that hold a slot.
   * - ``config_bus``
     - ``tvn_config_if.unit``
     - ``sweep_steps``, ``sweep_step`` and ``sweep_margin``.

A slot is free, collecting, searching or done. A reserve is granted in the
cycle it is offered when a slot is free, the lowest free slot first. The slot
records the owner's tag and generation, the number of page levels L of the
page type and the centre offsets. The step count S is ``sweep_steps`` clamped
to 2 to 15. The sweep configuration is read directly and must not change while
a slot is held.

Figures are registered on arrival and checked against the slot named by
``aux.unit`` in the next cycle. A figure is stored only when the slot is
collecting, its tag and generation own the slot, its level is below L and its
step below S. The first figure of a position is kept and a repeat is ignored.
Figures are kept in a one-read one-write RAM wrapper of 128 words of 32 bits,
addressed by slot, page level and step. A bit map of received positions,
rather than a count, decides when all L x S figures are in, so a repeated
figure cannot complete a sweep early. A slot whose page type has no page levels goes straight to done with
zero offsets.

The valley search serves one slot at a time and reads one figure a cycle,
level by level and step by step, so a search takes L x S cycles plus four
pipeline stages. The stages are as follows.

#. The memory read is issued.
#. The bin between reads i - 1 and i, ``|ones(i) - ones(i - 1)|``, is
   formed, and the lowest syndrome weight is tracked with a flag when it is
   shared.
#. A window of three bins tests the middle one against both neighbours, and
   the smallest qualifying bin is kept, the lowest index on a tie.
#. The level offset is formed and written into the slot's result.

Bin i lies between sweep reads i and i + 1. It qualifies when it has a bin on
each side (0 < i < S - 2) and its width plus ``sweep_margin`` is below the
width of each neighbour. The offset is the exact value of the sum in the table
below, saturated once to -128 to 127. With h = floor(S/2), c the level's
centre and d = ``sweep_step``:

.. list-table::
   :header-rows: 1

   * - Case
     - Offset of the level
   * - A bin i qualifies
     - c + (i - h) d + floor(d/2) for the qualifying bin with the smallest
       width
   * - No bin qualifies, one read has the lowest weight
     - c + (j - h) d for that read j
   * - No bin qualifies, several reads share the lowest weight
     - c

Levels outside the page type read 0. Once the last level is written the slot
is done. One result is offered at a time on ``result_valid``, the lowest done
slot first, and it is held until it is taken or its slot is freed. Taking the
result frees the slot.

A release whose slot, tag and generation match the owner frees the slot, and
so does a kill of the owner's tag and generation, in any state. A slot freed
while it is searched aborts the search, so no stage writes into a slot that is
granted again in the next cycle. ``busy`` is high for every tag that owns a
slot.

The history holds 15 read levels of 8 bits for each of the 32 dies in a
register file, with a written flag per die in flops. A write stores page level
i of the page type into the page type's i-th read level and leaves the others.
``lookup_offsets`` is registered, and a lookup of a die in the cycle of its
write returns the old entry. The register file is read only when the lookup
die differs from the die read last or a write has reached that die since the
read, because its read data holds between reads. Reset clears the
history and frees both slots.

Statistics counters
~~~~~~~~~~~~~~~~~~~

``tvn_stats`` is built when ``EnableStats`` is set. Its 74 counters are read
through ``tvn_table_if`` with a seven-bit word address inside the window at
0x800.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counters
     - Event
   * - 0x800 + 4 t
     - t = 0 to 6
     - Completion with tier t
   * - 0x820 + 4 s
     - s = 0 to 4
     - Completion with status s
   * - 0x840 + 4 p
     - p = 0 to 8
     - Bit-flipping decode ended after p passes
   * - 0x880 + 4 i
     - i = 0 to 20
     - Min-sum decode result after i iterations
   * - 0x900 + 4 d
     - d = 0 to 31
     - Completion of die d

The counters are 32 bits and saturate at 0xFFFFFFFF. A write of any data
clears the addressed counter. Other words read zero and ignore writes. A
completion counts once in each of the tier, status and die groups.

Events are registered once before they reach the counters, because
``done_valid`` follows the completion handshake at the block's ports. Each of
the five groups has one incrementer, which is enough because a group sees at
most one event a cycle. A clear takes effect in the cycle of its write strobe.
The increment that reaches the counter in that cycle belongs to an event of the
cycle before, and the clear drops it. An event in the strobe's own cycle is
counted after the clear, and the counter then reads 1.

A register read strobes the unit one cycle after its APB access starts. The
event that reaches a counter in the strobe cycle belongs to a completion taken
in the setup cycle, which the read must include, so each group forwards it
into its read port. When the registered event hits the addressed counter and
the counter is not saturated, the port shows the low part plus one from the
group's own incrementer. A wrap of the low part shows as a waiting carry,
which never meets a real one because a counter never wraps with a carry
waiting. A read
therefore returns the events up to the cycle before its strobe and the clears
up to one cycle before it. The forward adds a five-bit compare and a
multiplexer to a flop-to-flop path inside the strobe cycle. The answer cycle,
from the register file's read data through the high-part adder to
``prdata``, is unchanged. The event register was kept where it is. Without
it the events would run from the context manager's flops straight into the
counter increment, and a clear meeting an event would have to load 1 to keep
the clear rule.

Each counter keeps its low 10 bits in flops, with a carry flag, a known flag
and a full flag. The high 22 bits of all counters are in one 128-word
register file addressed by the counter's word. An increment that wraps the
low part raises the carry flag. A carry engine takes the lowest waiting carry
in any cycle without a register read, reads the high part, and writes it back
plus one in the next cycle, which also drops the carry flag and sets the known
flag. A high part whose known flag is low reads as zero, so neither reset nor
a clear writes the register file, and its write port belongs to the engine.
A clear resets the four fields of its counter and cancels a carry of that
counter in flight.

A counter takes 1,024 events between two of its own carries, far more than
the engine needs while register reads leave it cycles, and the group checker
asserts that a wrap never meets a waiting carry. A counter saturates when its
high part is all ones after a carry and its low part reaches all ones. A
register read takes the macro read port in its strobe cycle and returns the
high part, plus a waiting carry, beside the low part in the next cycle, and
the answer is held until the next read.

Output unit
~~~~~~~~~~~

The CRC runs over all K bits and is compared with the CRC-32 residue
0xC704DD7B, which equals comparing the computed CRC with the stored one.
Descrambling and the buffer write take one stage, the data part of the CRC
update the next, then a 32-bit loop stage. The first output beat follows the
grant response by three cycles, four after the context manager's grant, and
``done_valid`` follows the last beat by one. A source is admitted only while
the two-entry verdict queue has room, and never in a cycle with a kill pulse.
A kill while a commit request is outstanding is left to the grant or refusal.

The bypass, min-sum hard and rebuilt sources are hard sources and take turns.
After one of them is admitted, the waiting sources that follow it in the
order bypass, min-sum hard, rebuilt go first, so no hard source is admitted
twice while another one waits. The soft source takes a buffer only when both
are empty, or next after a hard codeword was admitted while it waited.

A header with ``plain`` set loads the all-zero state into the descrambler.
The LFSR never leaves that state, so the columns are written and CRC checked
exactly as they arrive, whatever the seed field holds. Only the rebuilt
source sets ``plain``. When a plain word fails its CRC, ``rebuild_crc`` is
pulsed instead of ``miscorrection``, and the verdict goes to the sequencer as
for any other word.

Every verdict carries the peer mark of its header. A peer word that passes is
not committed. Its buffer waits in the peer-ready state and is streamed to
the accumulate port once the port is free. The port is free when no commit
request is pending or waiting for its response, no host stream is in
progress and no transfer is reading a buffer. When both buffers have passed,
the older goes first, host word or peer word. A transfer reads one 128-bit
beat a cycle for K/128 cycles without a stall, because the accumulate port
has no ready. The beats leave through a register three cycles after the
transfer starts, with the tag, generation, slot and member of the buffer and
``last`` on beat K/128 - 1. No transfer beat reaches ``out_tdata``. The port
is free again after the last buffer read, so a host commit request can rise
with the last accumulate beat. The host port is therefore held for K/128
cycles per transfer.

A transfer that has started always runs to its last beat, and its buffer is
freed with that beat. The tag stays busy until then. A kill of a peer word
that waits for the port frees its buffer at once, and no transfer starts in
the kill cycle. A peer word that fails its CRC is freed after its verdict and
counts as a miscorrection.

.. list-table::
   :header-rows: 1

   * - Buffer state
     - Held
     - Leaves on
   * - ``BufFree``
     - Nothing
     - Admission.
   * - ``BufFill``
     - A word being written and CRC checked
     - The verdict (to ``BufReady`` or ``BufPeerReady`` on a pass, else
       freed). A kill is remembered and frees the buffer at the verdict
       without reporting it.
   * - ``BufReady``
     - A host word that passed
     - Its commit request, or a kill.
   * - ``BufRequest``
     - A host word with a commit request open
     - The grant (to ``BufStream``) or the refusal.
   * - ``BufStream``
     - A granted host word
     - Its last output beat.
   * - ``BufPeerReady``
     - A peer word that passed
     - The start of its transfer, or a kill.
   * - ``BufTransfer``
     - A peer word being moved
     - Its last accumulate beat.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tvn_out``
     - Admission of the four sources, descrambler, CRC stages, verdict
       queue, buffer states and the buffer memory.
   * - ``tvn_out_stream``
     - The port decision, the commit request, the buffer read, the two-beat
       skid buffer toward the output stream, ``done_valid`` and the
       accumulate beats.

The unit testbench checks every accumulate beat against the word it
descrambles on its own, and checks that no beat appears beside an output
beat, while a host word is granted, or (apart from the last beat) while a
commit request is open. It answers commit requests after up to 150 cycles in
one phase, so that peer verdicts arrive while a request is open. It sweeps a
kill across the cycle in which the port frees for a waiting peer word, and
expects the word either dropped or moved in full.

Parity rebuild unit
~~~~~~~~~~~~~~~~~~~

``tvn_rbd`` holds the two rebuild slots. Its top level takes reservations,
keeps the one peer request on offer, registers peer outcomes and member
lookups, and drives ``busy``, the status toward the register block and the
two events of the unit. The work is split over three submodules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tvn_rbd_table``
     - Descriptor RAM with register access and the member fetch of both
       slots, member counts, write counts, the write-count sample of every
       tag, ``REBUILD_PAGE_BITS``, and the sample comparison of each slot.
   * - ``tvn_rbd_slot`` (two)
     - Owner and request fields, the member table, the member walk, the next
       member to issue, the answers of issued members and the slot state.
   * - ``tvn_rbd_accum``
     - Input register of the accumulate port, the read-XOR-write pipeline,
       one accumulator per slot, and the readout of the rebuilt word.

A slot goes through the states below. A kill of the owner acts in Entry,
Run, Fail and Offer. Every release passes through Release, where the slot
stays in use while a word of its owner still moves into it (an accepted
transfer not yet written, an open transfer of the owner on the accumulate
port, or a first beat in that cycle), so in Release the busy outputs follow
the port within the cycle. A kill in Run or Fail passes through Drain first,
because a transfer that the output unit started in the cycle before the kill
sends its first beat two cycles after it.

.. list-table::
   :header-rows: 1

   * - State
     - Work
     - Leaves for
   * - Free
     - none
     - Entry at a grant
   * - Entry
     - member count and sample checks on the registered request
     - Run, Fail with a stripe mismatch, or Release at a kill
   * - Run
     - member walk, peer requests, answers and transfers
     - Offer when every peer is accumulated and one member was lost, Fail,
       or Drain at a kill
   * - Fail
     - ``req_fail`` on offer
     - Release once it is taken, or Drain at a kill
   * - Offer
     - rebuilt header on offer
     - Stream when the header is taken, or Release at a kill
   * - Stream
     - the 64 columns
     - Release after the last column is taken, kill or not
   * - Drain
     - holds the slot for one cycle
     - Release
   * - Release
     - holds the slot while a word of the owner moves in
     - Free, or Entry at a grant

The Entry check runs in the cycle after the grant, on the count of the
descriptor as it stands after the writes of the grant cycle, so a write
strobed in the grant cycle has moved the count away from the sample. A
write that reaches the descriptor, or ``REBUILD_PAGE_BITS``, while the slot
is in Entry or Run also ends the rebuild in a stripe mismatch. This covers a
write that the register block let through before ``stripe_busy`` rose.
Entry also latches the member count, the page mask and the attempt limit,
so the rest of the rebuild does not read the registers again.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Memory
     - Size at Z = 512
     - Built as
   * - Descriptor table
     - 512 x 29 bits (14,848)
     - ``tvn_ram_sp``, two ``fakeram7_256x32``
   * - Accumulator, one per slot
     - 256 x 128 bits (32,768)
     - ``tvn_ram_1r1w``, four ``fakeregfile_128x64``
   * - Member tables, two
     - 32 x 36 bits each (state, attempt, die, page address)
     - flops
   * - Write counts, samples, member counts
     - 16 x 24, 32 x 24 and 16 x 6 bits
     - flops
   * - Readout gather and column register
     - 384 and 512 bits
     - flops

At Z = 64 an accumulator is 32 x 128 bits on three ``fakeregfile_32x46``,
and the readout needs no gather or column register.

Member issue
^^^^^^^^^^^^

Each slot walks its members in order and fetches one descriptor word per
member. The descriptor RAM gives a register strobe the whole port in its
strobe cycle, so the read data is on the RAM output in the next cycle as the
register block expects. In every other cycle one fetch is made, and the two
slots take turns when both ask. The word arrives one cycle after the fetch
and is written into the member table in that cycle, with the lost test and
the member's page address formed on the way. A lost member is counted and
never issued. A second lost member ends the rebuild in a stripe mismatch at
once, and so does a walk that finds none.

A member waits in the table as pending, after its first fetch or after a
failed attempt. The next member to issue is the lowest pending member of the
slot, found by a 32-bit priority search, while the slot has fewer than eight
issued members without an answer. First reads therefore leave in member
order, and a retry goes ahead of the first reads of higher members. One
request register serves both slots in turn. A member counts as issued from
the cycle its request is loaded, and a kill of the owner withdraws the
request in the next cycle. A failed slot offers its ``req_fail`` through the
same register, after any peer request already on offer has been taken.

Peer outcomes are registered before the owner check. A failed attempt puts
the member back to pending at the next attempt. An erased page, or a failure
at the last attempt, ends the rebuild. A member lookup is answered from the
member table through a register, one cycle after the lookup.

Accumulate pipeline
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Port beat into the input register, beat count of the port
   * - 1
     - At the first beat, accept for a slot in Run whose owner matches,
       whose member is issued and which is not killed in this cycle. Read
       of the beat address in that slot's accumulator.
   * - 2
     - XOR of the beat with the read data, or the beat alone in the first
       word of a rebuild, written back to the same address. The last beat
       marks the member accumulated.

Every beat of an accepted transfer is taken one a cycle, and a transfer
that is not accepted is dropped whole. A slot is filling from the accepted
first beat to the write of the last beat, and no release happens while it
is filling. The read of a beat and the write of the beat before it always
address different words, also when the next transfer into the same slot
follows at once, because its first read (word 0) meets the write of the
last word.

Rebuilt word
^^^^^^^^^^^^

The readout offers the header of one slot in Offer at a time and reads the
accumulator through its read port once the header is taken, with no
transfer into that slot possible by then. At Z = 128 and below the held RAM
output is the row of columns, and the next read is made in the cycle the
last column of the row is taken, so a column leaves every cycle. Above
Z = 128 the first beats of a column gather in a register and the last one
goes with them into the column register, and its read waits until the
column register is free. At Z = 512 a column leaves every four cycles.

When the number of peers is even, the CRC of K - 32 zero user bits is XORed
into the top 32 bits of the last beat as it is read. It is a constant
function of Z evaluated at elaboration (0x2AB6DDF0 at Z = 64 and 0x9120DC06
at Z = 512), placed with information bit K - 32 + i holding CRC bit 31 - i.

Rebuild time
^^^^^^^^^^^^

At Z = 512 the flash input is the serial stage of a rebuild, 288 beats a
peer. The slot keeps up to eight peer reads outstanding, and each peer's
decode and 256-cycle accumulate transfer overlap the bursts of the next
peers, so after the last burst only one decode, one transfer and the
rebuilt word of 64 columns at one column every four cycles remain. A peer
that needs retries adds a read time for each retry.

A slot counts a peer as outstanding until its outcome returns, after its
decode and CRC verdict, not when its burst ends. Past eight peers the
flash input therefore waits about 344 cycles for each group of eight reads.
The table gives the times of ``make test-tb_rebuild_time_z512`` (seed 140)
at a read time of 2,000 cycles, with clean peers and no other traffic. The
lost member fails its one own read, and the rebuild starts when the request
takes its slot, 2,319 cycles after acceptance. The last column leaves 881
cycles after the last peer burst at every stripe size.

.. list-table::
   :header-rows: 1

   * - Members
     - Last peer burst after the slot take
     - Slot take to completion
     - Acceptance to completion
   * - 2
     - 2,299
     - 3,180
     - 5,499
   * - 8
     - 4,027
     - 4,908
     - 7,227
   * - 16
     - 6,675
     - 7,556
     - 9,875
   * - 32
     - 11,971
     - 12,852
     - 15,171

Write-path encoder
~~~~~~~~~~~~~~~~~~

The encoder has an intake side and an emitter, joined by a one-beat intake
register. The intake side tells header beats from data beats, counts the data
beats of a packet, marks a short or long packet on the beat where it shows,
and drops the excess beats of a long packet without passing them on. The
emitter takes the beat in the intake register and pushes at most one program
beat a cycle into a two-entry buffer in front of the program data port.
``wr_tready`` is formed from flops of the unit only, so no port's ready
reaches another port in the same cycle.

.. list-table::
   :header-rows: 1

   * - Emitter state
     - Program beats pushed
     - Work of the cycle
   * - Header
     - the header fields in a zeroed beat, start flag
     - CRC register to its initial value, scrambler loaded with the seed
   * - Data
     - K/128 information beats
     - CRC step over the beat, or over the low 96 bits of the last beat with
       the CRC placed in its top 32 bits, scramble, and the group assembly
       toward the block engine (four beats at Z = 512, one at Z = 64)
   * - Wait
     - none
     - until the end token of the block engine has passed the accumulators
   * - Solve
     - none
     - parity column 64 (and 65 at Z = 64) from the row sums into the
       parity register
   * - Parity
     - N/128 - K/128 parity beats, abort flag on the last for a length error
     - the next parity column in the cycle the last beat of the previous one
       is pushed

The row sums come from one ``tvn_block_engine`` with its column write and its
end hold tied off. The group of column 63 carries the end token, and the
solve starts when that token leaves the accumulators, so every block of the
codeword is in the sums. One set of accumulators is enough, because a data
beat of the next packet is taken only after the last program beat of the
current one has been taken on the port, so its first block reaches the
accumulators only after the last parity column has been formed.

At Z = 512 a group of four beats has at most four blocks, so the engine is
free whenever a group is complete and the emitter does not look at
``engine_free``. That keeps the lookup of the block table out of the path to
``wr_tready``, and the unit's checker asserts that the engine is free at
every group. At Z = 64 a beat carries two columns and up to eight blocks, and
the emitter waits for the engine before it takes each data beat.

The CRC of the last beat is formed from the intake register, through the
96-bit CRC step and the scrambler's keystream, into the program buffer and the
engine's input register, about a dozen XOR levels. The p64 sum is taken from
the accumulator register into the parity register in its own cycle, and each
later column takes an eight-way row select and one or two XORs.

The completion tag is taken from the header beat as it leaves the program
port, and the completion is pushed into the four-entry queue at the
handshake of the last program beat. A count of the packets whose header has
been taken and whose completion has not stops the intake of a header at
four, so the queue never overflows.

.. list-table::
   :header-rows: 1

   * - Z
     - Cycles a codeword, back to back, ready sink
     - User data rate at 320 MHz
     - Measured by
   * - 512
     - 297.9
     - 4.40 GB/s
     - ``make test-enc_z512``
   * - 64
     - 266.9
     - 0.61 GB/s
     - ``make test-enc_z64``

At Z = 512 a codeword takes 1 + 256 + 32 program beats and nine idle
cycles: eight from the last data beat to the first parity beat (the engine's
four block steps of column 63, its three pipeline stages and the solve), and
one in which the next packet's first data beat waits for the last program
beat to leave the buffer.

Shared modules
~~~~~~~~~~~~~~

Three modules in ``rtl/common`` hold the logic that the read path and the
write path both need, so that neither path has a copy of its own.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Used by
   * - ``tvn_block_engine``
     - Block sequencing from a constant table of the base matrix, the Z-wide
       rotator in two stages (low shift bits, then high), and the eight row
       accumulators. The accumulator register is also an output
       (``row_sums``) and holds the sums after the end token until the next
       block arrives.
     - ``tvn_syn``, ``tvn_enc``
   * - ``tvn_scrambler``
     - The 32-bit LFSR of the *Decoding specification*, loaded with the seed
       and advanced ``Width`` steps a cycle, with its keystream of ``Width``
       bits.
     - ``tvn_out`` (Width = Z), ``tvn_enc`` (Width = 128)
   * - ``tvn_crc_step``
     - The CRC-32 update over ``Width`` bits as two XOR terms, one of the old
       state and one of the data, so that a user can register the data term
       apart.
     - ``tvn_out`` (Width = Z), ``tvn_enc``

The syndrome and output units were synthesized alone (flow synthesis of
their flat-port tops) before and after they took the shared modules, with no
other change to their logic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Z
     - Cells before
     - Cells after
     - Change
   * - ``tvn_syn``
     - 64
     - 12,980
     - 12,896
     - -0.6 %
   * - ``tvn_syn``
     - 512
     - 72,159
     - 72,910
     - +1.04 %
   * - ``tvn_out``
     - 64
     - 4,647
     - 4,706
     - +1.3 %
   * - ``tvn_out``
     - 512
     - 14,361
     - 14,306
     - -0.4 %

The syndrome unit at Z = 512 gains 751 cells (1.04 %) and 0.9 % of area,
all of it in the block engine (832 more, the rest of the unit 81 fewer). The
engine's accumulator register became the output ``row_sums`` of 4,096 bits,
which the synthesis of a kept module buffers at its boundary (661 more
buffers), and the register now also loads on the end token, which turns its
load select from AND-OR into OR-AND cells of about the same count.

The output unit at Z = 64 gains 59 cells but only 0.2 % of area
(1,136.6 to 1,138.8 um2). Its XOR cells, which make up the descrambler and the
CRC, are 22 fewer. The other 81 are small AND, OR and AO cells of unchanged
select logic that the mapper without ABC laid out differently once the
matrices became parameters of the shared modules.

Registers
~~~~~~~~~

Table and statistics accesses are registered before they leave the block,
so no APB input reaches a macro pin in the cycle it arrives. A read strobes
the unit one cycle after the access starts and takes its data the cycle
after that, which gives two wait states. Writes take none, and land in the
table one cycle after the access. A read of ``STRIPE_MEMBER`` takes the same
path to the descriptor RAM of the rebuild unit, and only bits 28:0 of its
read data are passed on.

The APB address is 13 bits. A word from 0x1000 to 0x17FC names descriptor
d = ``paddr[10:7]`` and member m = ``paddr[6:2]``, and ``member_addr`` is
{d, m}. Every address missing from the register table gets PSLVERR, and
0x1800 to 0x1FFC among them.

A write to ``STRIPE_MEMBERS`` d, to a ``STRIPE_MEMBER`` word of d or to
``REBUILD_PAGE_BITS`` is judged in its access cycle against ``stripe_busy``
or ``slot_busy`` of that cycle. A refused write gets PSLVERR and sends no
strobe. An accepted one strobes the rebuild unit in the next cycle from the
table write register, and the write count follows a cycle later. A slot taken
in the access cycle of an accepted write sees the strobe at its entry check,
one cycle after the grant, and a slot taken later sees the moved write count,
so either way the rebuild ends in a stripe mismatch at entry. These registers
are not idle registers and may be written while requests are busy.

``REBUILD_CONFIG`` is an idle register like the other configuration registers
and drives ``rebuild_enable`` and ``peer_retries`` of ``config_t``.
``PEER_RETRIES`` is passed on as written and clamped to 8 in the rebuild
unit. ``REBUILD_PAGE_BITS``, ``REBUILD_STATUS`` and the member and write
counts of ``STRIPE_MEMBERS`` are read from the outputs of the rebuild unit
without wait states.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Event
     - Driven by
   * - 0x040 to 0x05C
     - ``BUSY_TAG_COUNT`` to ``TIMEOUT_COUNT``
     - ``busy_tag`` to ``timeout``
     - ctx, syn, out
   * - 0x060, 0x064
     - ``WRITE_SENT_COUNT``, ``WRITE_LENGTH_COUNT``
     - ``sent``, ``length_error`` of ``tvn_write_report_if``
     - enc
   * - 0x074
     - ``REBUILD_START_COUNT``
     - ``rebuild_start``
     - rbd
   * - 0x078
     - ``REBUILD_DONE_COUNT``
     - ``rebuild_done``
     - ctx
   * - 0x07C
     - ``REBUILD_FAIL_COUNT``
     - ``rebuild_fail``
     - ctx
   * - 0x080
     - ``STRIPE_MISMATCH_COUNT``
     - ``stripe_mismatch``, interrupt event 8
     - rbd
   * - 0x084
     - ``REBUILD_CRC_COUNT``
     - ``rebuild_crc``, interrupt event 9
     - out

Every field of ``events_t`` has one driver, and ``tvn_top`` ORs the events of
the context manager, the sequencer, the syndrome unit, the output unit and the
rebuild unit into the bus that the register block counts. ``paddr`` is 13
bits at the flat top and in the gate-level wrapper.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Shape at Z = 512
     - Implementation
   * - Hard codeword buffers
     - 4 x (72 x 512)
     - RAM wrapper, 8 ``fakeram7_128x64`` tiles each
   * - Output buffers
     - 128 x 512, one buffer in each half
     - one-read one-write wrapper, 8 ``fakeregfile_128x64`` tiles (2
       ``fakeregfile_64x64`` at Z = 64)
   * - Min-sum APP, edge signs, channel signs, layer minima, Q buffer and
       phase-two delay
     - as in the min-sum core's store table
     - RAM wrappers with registered inputs
   * - Min-sum latest and previous layer minima
     - 2 x 8,704 bits
     - flops, read in full every cycle
   * - LLR tables
     - 2 x (168 x 32)
     - one-read one-write wrapper
   * - Soft-read buffers
     - 2 x 4 banks x (72 x 384)
     - one-read one-write wrapper, 6 ``fakeregfile_128x64`` tiles per bank,
       48 in all (6 ``fakeregfile_64x64`` per buffer at Z = 64)
   * - Sweep figures
     - 2 slots x 4 levels x 16 steps x 32 bits (4,096 bits)
     - one-read one-write wrapper asked for a macro, 1 ``fakeregfile_128x64``
   * - Offset history
     - 32 dies x 15 read levels x 8 bits (3,840 bits)
     - one-read one-write wrapper with a write mask, asked for a macro, 3
       ``fakeregfile_32x46``, and a written flag per die in flops
   * - Statistics counters
     - 74 x 32 bits in five groups
     - low 10 bits in flops, high 22 bits in a one-read one-write wrapper
       asked for a macro, 1 ``fakeregfile_128x64``
   * - Context request fields
     - 32 x 43 bits
     - one-read one-write wrapper asked for a macro, 1 ``fakeregfile_32x46``,
       written from a register the cycle after acceptance so that no command
       input reaches the macro, with the write register forwarded to a start
       in that cycle. The write register loads only on acceptance.
   * - Sequencer records and retry table
     - as in the sequencer's storage table
     - one-read one-write wrappers asked for macros
   * - Stripe descriptors
     - 512 x 29 bits (16 descriptors of 32 members)
     - single-port wrapper, 2 ``fakeram7_256x32``
   * - Rebuild accumulators
     - 2 x (256 x 128)
     - one-read one-write wrapper, 4 ``fakeregfile_128x64`` each (flops at
       Z = 64)
   * - Context states, read tracker, rebuild member tables and write counts
     - under 4,096 bits each
     - flops

Synthesis
---------

Flow
~~~~

The block is synthesized and laid out by the stock OpenROAD flow for ASAP7,
from one flow configuration (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``). The SDC gives the clock a period of 3,125 ps
(320 MHz) and 50 ps of uncertainty. Every port of the block has a maximum
delay of 937.5 ps (30 % of the period) and a minimum delay of 20 ps, every
input is driven by a ``BUFx2_ASAP7_75t_R`` and every output drives 4 fF. ``make synth``
synthesizes the block at Z = 512 and times the data paths of the netlist
(``syn/timing.tcl``), and ``make pnr-block-synth`` takes it at Z = 64 through
synthesis and floorplan.

At Z = 64 the block is more than five times the 40,000 cells that one layout
can take, so ``make pnr`` lays out its units one at a time at Z = 64. Each unit
is placed under a top with flat ports generated by ``syn/unit_top.py``, because
an interface port on a top level would take the default Z of 512. The port
delays of a unit top count from the clock at one of its flops, because counted
from the port every input would carry the insertion delay of the shared clock
tree as hold. They are set by the port budgets below.

The min-sum core is laid out at Z = 32, its smallest size, in three parts that
are hierarchical blocks of the stock flow (61,663 cells in all). The datapath
block has 28,182 cells, one slot memory block of 12,580 cells and 6 macros
serves both slots, and the parent (8,321 cells and 18 register-file macros) places the
three block instances as macros from their abstracts and routes the wires
between them. ``make pnr-ms`` and ``make pnr`` start the parent only when both
abstracts exist.

A unit passes when every net is routed, detailed routing leaves no DRC
violation, and the setup and hold slack after extraction are zero or more at
both corners. ``make pnr`` prints these figures in one table and fails when a
unit fails or a figure is missing, and ``make pnr-summary`` prints the table
from the layouts already run. ``make pnr-retime`` times the finished layouts
again at both corners on their own extracted wires under the SDC of the tree
(``syn/retime.tcl``), for a port budget that changed after a layout ran. It
reproduces the final report's slacks under the SDC of the layout, and it is
valid only while the unit's RTL is that of its layout.

Port budgets
~~~~~~~~~~~~

Every net between two units has one arrival time at the unit edge, given in
the SDC by the net's name in ``tvn_top`` (``peer.req_ready``). The sender's
layout must drive the net by then, so its output delay is the period less the
arrival. The receiver's layout takes the net from then, so its input delay is
the arrival. The two sides of every boundary therefore add up to one cycle.
``syn/unit_top.py`` writes the ``tvn_top`` net of each port of a unit top
beside it (``port_nets.tcl``). A port of the block itself keeps 30 % of the
period on the far side, in the unit layouts as in synthesis. Every port has
a minimum delay of 20 ps. A receiver therefore assumes that a net changes no
earlier than 20 ps after the clock, and the hold check of the sender's output
asks for 20 ps less than the 50 ps clock uncertainty, which is more.

A net that leaves a flop of its sender through little logic arrives at 40 %
of the period (1,250 ps), which leaves the receiver the larger share, because
inputs often feed deeper logic than outputs leave. A net that its sender forms
through logic from its own inputs arrives later by that logic's delay after
synthesis of the unit, plus 30 % for wires and 50 ps of clock uncertainty for
each unit on the way. Its sources then arrive earlier than 1,250 ps where the
chain needs it. The chains are these:

* The ready of every event source of the sequencer is formed from the valid
  and tag of every source, about 1,000 ps after synthesis. The sources arrive
  at 930 ps and the readies at 2,470 ps.
* The read ID of a flash burst goes from the port to the context manager
  and its entry goes to the syndrome unit, which closes ``fdata_tready`` and
  ``hard_buf.alloc_valid``. The ID arrives just after the port's 937.5 ps, at
  940 ps, and the entry at 1,555 ps.
* The kill interface arrives at 930 ps, and the busy flags that the units
  form from it and from their inputs (the rebuild unit's from a transfer on
  ``accumulate``) at 1,520 ps. The context manager takes the busy flags into
  a register for the idle flag, which leaves it from flops at 1,250 ps.
* The arbitration of the output unit answers the header valids of its four
  sources at 1,980 ps.
* The tag and generation of a soft-read reservation leave flops of the
  sequencer and arrive at 930 ps, because the assembler matches them against
  the kill interface before it answers at 1,530 ps. The buffer of a
  soft-read column request leaves a flop of the scheduler and arrives at
  930 ps in the same way, because the assembler matches it against its
  pipeline before it answers at 1,550 ps.
* Outputs that the reset closes arrive at 1,700 ps, and those of the min-sum
  core at 2,100 ps, because the reset crosses its parent's core past the
  blocks.

The event flags of four units are merged by an OR gate in ``tvn_top``, which
lies in no unit layout. The senders' ``*_events`` nets and the register
block's ``all_events`` net both arrive at 1,250 ps, so that gate is timed by
neither side.

The blocks of the min-sum core keep 30 % of the period on every pin, because
the parent times the block pins on each block's own timing model.

Flow settings
~~~~~~~~~~~~~

The table gives the settings that differ from the stock flow.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses SystemVerilog interfaces, which slang elaborates.
   * - ``SYNTH_ARGS``, ``ADDER_MAP_FILE``
     - ``-noabc``, empty
     - ABC maps all of the logic, adders included, once after the generic
       synthesis.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 18,432
     - The stock limit of 4,096 bits rejects the constant schedule and shift
       tables (up to 512 x 36 bits), which map to logic.
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_MINIMUM_KEEP_SIZE``
     - 1, 20,000
     - The synthesis report then gives cells by unit.
   * - ``CORNERS``
     - ``WC BC``, with the one model of each macro at both
     - Setup and hold are checked at the slow and the fast corner.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 30 %, 0.45 (platform 0.60)
     - Room is left for hold buffers, which may reach half the instances.
   * - ``MACRO_PLACE_HALO``
     - 2 um (platform 10 um)
     - Each halo around the many small register files is lost area.
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fake macros have no GDS.
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps, 30 ps in the rebuild unit, 35 ps in the min-sum slot memory,
       50 ps in the min-sum parent
     - Nothing repairs hold after detailed routing, which in these three
       parts took more than 20 ps of fast-corner hold (*Hold after routing*).
   * - ``REPAIR_BUFFER_PERCENT``
     - 50 % (stock 20 %), given to both repairs by ``syn/hold_repair.tcl``
     - Unit inputs and register-file write pins need more hold buffers than
       the stock limit allows.
   * - ``HOLD_REPAIR_PASSES``, ``syn/grt_hold_repair.tcl``
     - 4
     - Legalizing hold buffers that crowd macro pins moves cells by up to
       16 um, and the stock flow times nothing after that.
   * - ``syn/grt_report.tcl``, ``syn/pnr_report.tcl``
     - worst fast-corner hold endpoints after global routing and after
       extraction
     - Only the final report sees the hold that detailed routing takes.
   * - Flow make
     - ``-j1``
     - Under ``make -j`` the stock flow asks for ``2_1_floorplan.sdc`` before
       the floorplan step writes it.
   * - Min-sum blocks, ``MAX_ROUTING_LAYER``
     - M5
     - The parent joins the power grid of a block with M6 straps across it,
       which the abstract of a block routed higher obstructs (PDN-0006).
   * - Min-sum parts, ``syn/ms_pdn.tcl``
     - RAM macro grid in a block, block grid in the parent
     - The block grid of the platform joins no RAM macros, and its standard
       grid joins no blocks.
   * - Min-sum parts, ``syn/macro_check.tcl``
     - stops on an overlap of two macros
     - Neither the macro placer nor the flow reports one.
   * - Slot memory, ``syn/ms_slot_macro_place.tcl`` and ``CORE_UTILIZATION``
     - six RAM macros in one row along the bottom with 12 um gaps, core at
       20 %
     - The macros obstruct M1 to M4 and the block routes up to M5, so their
       pins are reached only through the gaps.
   * - Slot memory, ``REPAIR_BUFFER_PERCENT``
     - 80 %
     - Its 3,000 or so register-file write pins need about three hold buffers
       each.
   * - Slot memory, ``PLACE_PINS_ARGS``
     - no ports on the bottom edge or the lowest 50 um of the sides
     - Ports beside the macro row or walled in by a macro leave global routing
       with overflow.
   * - Parent block placement (``syn/ms_macro_place.tcl``)
     - the two slot memory blocks side by side in the lower half of the core
       and the datapath block centred above them, with equal gaps between the
       blocks and to the core edges
     - Set in one row, the blocks left channels of under 10 um, in which
       global routing could not clear its overflow.
   * - Parent, ``CTS_ARGS``
     - the stock arguments and ``-no_obstruction_aware``
     - A tree that routes around the blocks left up to 270 ps of skew between
       flops of the parent, more than hold repair could make up.
   * - Parent, ``GPL_TIMING_DRIVEN``, ``GPL_ROUTABILITY_DRIVEN``
     - 0
     - Global placement of the few cells of the parent did not converge in
       these modes.
   * - Parent sources
     - block sources left out, ``undefined-param-override`` a warning
     - Yosys rejects a parameter on a cell whose module comes from a timing
       model.
   * - Block timing models
     - one per corner, written beside the one that ``BLOCKS`` reads, and read
       at their corners in its place
     - The stock flow reads one model of the slow corner at both corners,
       which times the block pins at the fast corner with the slow corner's
       clock tree inside the block.

Cells and timing after synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Units above 20,000 NAND2 equivalents keep their own module. The statistics
unit, the tracker, the register block and the control of the scheduler are
smaller and count in the top level. Cells are counted at the slow corner, a
macro as one. Both runs are of commit c639eba, the release RTL with the
write-path encoder. The Z = 64 run (``make pnr-block-synth``) took 22 minutes
to the end of the floorplan at 1.5 GB, and the Z = 512 run (``make synth``)
took 76 minutes with its timing at 5.8 GB. The encoder was added after the
budgets were set and has none.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at Z = 64
     - Cells at Z = 512
     - Budget at Z = 64
     - Reason for the budget
   * - Min-sum core (``tvn_ms``)
     - 72,368
     - 593,297
     - 80,000
     - Z lanes of an 8-bit compare-and-add datapath and two Z-wide rotators
       grow with Z and are the decoder itself.
   * - Bit-flipping decoder and hard buffer store of the scheduler
     - 39,180
     - 245,263
     - 40,000
     - The syndrome register, the flip decisions and eight rotators grow
       with Z. The shared syndrome array of the hard buffers is a register
       file at every Z, and the skid buffers of the column readers are flops.
   * - Recovery sequencer (``tvn_seq``)
     - 25,723
     - 25,772
     - 30,000
     - 32 contexts of state and counters and the issue state of every tag
       are read by the ladder and the issue path in every cycle. Records,
       the plan file and the retry table are in register files.
   * - Context manager (``tvn_ctx``)
     - 24,933
     - 24,620
     - 30,000
     - 32 contexts with parallel watchdog compares and the read tracker do
       not depend on Z, and the request fields read only at the start are in
       a register file.
   * - LLR mapper (``tvn_llr``)
     - 6,804
     - 42,604
     - 7,000
     - Z table lookups a column.
   * - Write-path encoder (``tvn_enc``)
     - 15,101
     - 70,832
     - none
     - The block engine's Z-wide rotator and eight Z-bit accumulators, 43,543
       cells at Z = 512, and the two parity column registers grow with Z.
   * - Output unit, syndrome unit, assembler, tracker, statistics, registers,
       scheduler control and the top level
     - 42,277
     - 179,595
     - 75,000
     - The syndrome unit's Z-wide rotator and popcounts stay in logic. Both
       output buffers share one register file that is a macro at every Z,
       and the tracker's figures and history and the statistics high parts
       are register files.
   * - Total
     - 226,386
     - 1,181,983
     - 262,000 without the encoder
     -

At Z = 64 the block has 100 macros (14 ``fakeram7_128x64``, 33
``fakeregfile_128x64``, 35 ``fakeregfile_32x46`` and 18
``fakeregfile_64x64``) and 30,184 flops. At Z = 512 it has 540 macros (48
``fakeram7_128x64``, 8 ``fakeram7_256x256``, 278 ``fakeregfile_128x64``, 203
``fakeregfile_32x46`` and 3 ``fakeregfile_64x64``) and 140,994 flops. The
encoder has no macro. The
min-sum core holds 404 of them, among them the 179 tiles of the layer-minimum
store that both slots share.

With an ideal clock the worst setup slack after synthesis at the slow corner is
+286.8 ps at Z = 64 and +312.6 ps at Z = 512, on the input-to-output path from
``fdata_tid`` through the read-ID lookup and the buffer check to
``fdata_tready``, which the port delays bound. At Z = 512 the worst path
between flops has +616.5 ps (into the syndrome unit's block engine), none of
the worst 3,000 endpoints (down to +1,451.9 ps) lies in the encoder or the
min-sum core, and the reset paths have +875.2 ps. The worst hold slack before clock-tree synthesis is -52.3 ps at
both sizes, from a tracker flop (``figure_weight``) into the write data of the
sweep-figure macro. The floorplan of the whole block at Z = 64 runs to the end
of its power grid.

The table and the figures above are of commit c639eba. With the rebuild unit
both sizes were synthesized again with the same flow. ``make synth`` at
Z = 512 (commit 4fb9a2b, 65 minutes on a loaded machine, 5.9 GB) gives
1,219,637 cells and 552 macros, 36,021 of the cells in the rebuild unit,
whose descriptor table takes two ``fakeram7_256x32`` and whose accumulators
take eight ``fakeregfile_128x64``, and 25,130 in the sequencer. The worst
setup slack is +295.6 ps on the same ``fdata_tready`` path, and no endpoint
fails. The worst of the 502 rebuild-unit endpoints among the worst 3,000
has +1,159.7 ps, none of the sequencer's is among them, and the reset paths
have +528.5 ps. The worst hold slack before clock-tree synthesis is -52.3 ps
on the tracker path named above. ``make pnr-block-synth`` at Z = 64 (commit
4fb9a2b, 41 minutes on a loaded machine, 1.6 GB) gives 262,001 cells and 110
macros, 32,222 of the cells in the rebuild unit and 25,418 in the sequencer.
The sequencer went over its budget with the rebuild tier and came back under
it once the die and page type moved into the record and the plan fields read
only at the pick moved into a register file. Its floorplan timing has
+377.3 ps of setup slack on the same ``fdata_tready`` path and -52.3 ps of
hold before clock-tree synthesis. The block's floorplan takes a macro halo of
4 um, against 2 um in the unit layouts, because with 2 um the power grid
stopped on a narrow M2 channel between macros (PDN-0179). The rebuild unit
was added after the budgets were set and has none.

With the owed history writes, the reset of the min-sum core's issued block
and the driving cell and load of the SDC, both sizes were synthesized again
at commit dc598a9. ``make synth`` at Z = 512 (72 minutes on a loaded
machine, 5.9 GB) gives 1,217,190 cells and 552 macros, 26,603 of the cells in
the sequencer. Its worst setup slack is +255.6 ps on the ``fdata_tready``
path, through the read-ID lookup of the context manager, and no endpoint
fails. ``prdata`` has +511.4 ps, the reset paths have +346.4 ps, and the
worst hold slack before clock-tree synthesis is -52.3 ps on the tracker path
named above. ``make pnr-block-synth`` at Z = 64 (13 minutes, 1.7 GB) gives
262,424 cells and 110 macros, 26,294 of the cells in the sequencer and
32,002 in the rebuild unit. Its floorplan timing has +273.4 ps of setup
slack, from ``rst_n`` to a flop of the rebuild unit, and -52.3 ps of hold.
With the idle flag's register and the read-ID lookup wired from the port,
``make pnr-block-synth`` at commit e7e8087 (17 minutes, 1.7 GB) gives 264,041
cells and 110 macros, 26,147 of the cells in the sequencer and 32,420 in the
rebuild unit. Its floorplan timing has +246.8 ps of setup slack, from
``fdata_tid`` through the lookup to ``fdata_tready``, and -52.3 ps of hold on
the tracker path named above. The Z = 512 synthesis has not been run on that
RTL.

Each kept register copy is an instance of ``tvn_keep_copy``, because Yosys
merges bits of one register that take the same input even when the register is
kept. The row select of a RAM wrapper without registered inputs stays in the
wrapper, because in a module of its own it changed the cells of the units that
use it.

Unit layouts
~~~~~~~~~~~~

With the port budgets the units ran by ``make pnr UNITS=<unit>
PNR_CORES=<cores>``, side by side on one machine of eight cores and 24 GB.
The RTL of each unit is unchanged since the commit of its row. The
SDC changed after some of the layouts, for the idle flag, the read-ID lookup
and the two soft-read budgets (*Port budgets*), and ``make pnr-retime`` timed
the sequencer, the assembler, the context manager and the register block
again under the final SDC. The table gives those figures, which are the
layouts' own for every unit but the assembler. The tracker, the output unit
and the statistics unit ran with a minimum delay of -20 ps on every output
between units, so that their hold checks asked for 70 ps where the SDC now
asks for 30 ps, and their hold figures are the more conservative for it. Their
ports have the same budgets in the final SDC. Cells exclude fill, tap and tie
cells, the run time is the wall time of all steps, and the memory is that of
the largest step. The statistics unit's run time includes about 35 minutes
in which it was held to make room in memory.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit, cores
     - Cells
     - Macros
     - Setup slack, slow / fast corner
     - Hold slack, slow / fast corner
     - Unrouted nets
     - DRC violations
     - Run time, peak memory
   * - Register block (``tvn_regs``)
     - 97f4785, 1
     - 6,869
     - 0
     - +141.3 / +490.8 ps
     - +71.3 / +16.4 ps
     - 0 of 7,541
     - 0
     - 28 min, 2.9 GB
   * - Tracker (``tvn_trk``)
     - 09ba247, 1
     - 6,144
     - 4
     - +25.3 / +197.3 ps
     - +63.5 / +13.5 ps
     - 0 of 6,722
     - 0
     - 38 min, 3.0 GB
   * - Output unit (``tvn_out``)
     - 09ba247, 1
     - 8,211
     - 2
     - +138.3 / +358.8 ps
     - +69.1 / +3.4 ps
     - 0 of 9,006
     - 0
     - 45 min, 5.5 GB
   * - Statistics (``tvn_stats``)
     - dc598a9, 1
     - 9,446
     - 1
     - +284.5 / +662.0 ps
     - +75.6 / +11.8 ps
     - 0 of 9,629
     - 0
     - 87 min, 3.6 GB
   * - Assembler (``tvn_asm``)
     - e47c0df, 2
     - 14,135
     - 12
     - +293.2 / +430.9 ps
     - +64.7 / +10.1 ps
     - 0 of 15,800
     - 0
     - 45 min, 7.0 GB
   * - Write-path encoder (``tvn_enc``)
     - 1bd9a85, 3
     - 16,387
     - 0
     - +722.8 / +978.3 ps
     - +69.2 / +16.5 ps
     - 0 of 16,438
     - 0
     - 25 min, 6.3 GB
   * - Context manager (``tvn_ctx``)
     - 97f4785, 2
     - 28,550
     - 1
     - +26.8 / +117.6 ps
     - +71.1 / +0.4 ps
     - 0 of 29,093
     - 0
     - 68 min, 9.6 GB
   * - Recovery sequencer (``tvn_seq``)
     - e47c0df, 3
     - 32,137
     - 12
     - +49.0 / +522.2 ps
     - +86.0 / +15.8 ps
     - 0 of 33,798
     - 0
     - 60 min, 11.4 GB
   * - Rebuild unit (``tvn_rbd``)
     - e7e8087, 3
     - 42,199
     - 8
     - +6.0 / +186.0 ps
     - +99.9 / +1.8 ps
     - 0 of 43,075
     - 0
     - 79 min, 13.7 GB
   * - Scheduler with the bit-flipping decoder (``tvn_sched``)
     - 1bd9a85, 4
     - 48,619
     - 7
     - +34.2 / +225.2 ps
     - +76.9 / +15.7 ps
     - 0 of 49,631
     - 0
     - 60 min, 17.6 GB
   * - Min-sum datapath (``tvn_ms_datapath``), Z = 32
     - 1bd9a85, 2
     - 35,961
     - 0
     - +1,227.1 / +1,710.2 ps
     - +75.7 / +13.4 ps
     - 0 of 36,967
     - 0
     - 85 min, 11.9 GB
   * - Min-sum slot memory (``tvn_ms_slot_memory``), Z = 32
     - b8017b3, 4
     - 25,001
     - 6
     - +1,612.9 / +1,777.0 ps
     - +97.4 / +3.4 ps
     - 0 of 26,065
     - 0
     - 53 min, 11.1 GB
   * - Min-sum parent (``tvn_ms``), Z = 32
     - 96cb094, 3
     - 19,759
     - 21
     - +110.4 / +535.8 ps
     - +69.2 / +2.2 ps
     - 0 of 23,839
     - 0
     - 111 min, 24.2 GB

The assembler's layout ran with 1,250 ps for the soft-read reservation's tag
and generation and the soft-read request's buffer, and its final report
missed setup by 13.3 ps at the slow corner from ``reserve_gen`` to
``reserve_ready``. Under the final SDC, in which both leave flops of their
senders and arrive at 930 ps, its worst setup path is ``kill_tag`` to
``reserve_ready``. The worst setup path of the context manager is the read-ID
lookup from ``read_lookup_id`` to ``read_lookup_entry``, that of the
sequencer runs from ``read_alloc_ready`` to ``peer_req_ready``, and that of
the register block from ``paddr`` to ``prdata``. The tracker's is
``sweep_reserve_tag`` to ``sweep_reserve_ready`` and the output unit's
``bypass_header_valid`` to ``ms_hard_header_ready``, all port to port under
the budgets of their chains. The fast-corner hold of the context manager is
+0.4 ps at a write address pin of its request register file, after the hold
repairs met their 20 ps margin on estimated wires.

The rebuild unit's hold repairs aim at 30 ps (*Flow settings*), and its
fast-corner hold is +1.8 ps at a write data pin of an accumulator register
file. Its worst setup path runs from ``peer_req_ready`` to a flop of a
rebuild slot, at +6.0 ps, the end of the loop from ``peer_req_valid``
through the sequencer.

The scheduler's worst setup path runs from ``kill_gen`` to
``bypass_header_valid``, port to port, and its fast-corner hold is at an
enabled flop of the bit-flipping core that loads its own output. Its detailed
routing takes 17.6 GB, so it should not share the machine with another large
layout.

The min-sum datapath ran as the first step of ``make pnr-ms``
(``make build/flow_z32_tvn_ms_datapath/summary.txt``), from the synthesis and
floorplan that ``make pnr-ms-floorplan`` had written at the same commit, so
its run time leaves out those 4 minutes. The slot memory's hold repairs aim at
35 ps (*Flow settings*). Its run by the same target went on from the
synthesis, floorplan and placement of its run at 1bd9a85 on 2 cores, which the
margin does not change, because the repair in the floorplan step is for setup
alone and hold is first repaired in clock-tree synthesis. Its run time is the
3 minutes of those steps and the 50 minutes from clock-tree synthesis on. The
worst hold slack was +19.5 ps on global-route wires after the repair,
legalization and routing, and +3.4 ps at the fast corner after extraction, at
``wdata_in[7]`` of the first 128 x 64 register file.

The parent ran by its own target, with both block summaries taken as made
(``make -o <block summaries> build/flow_z32_tvn_ms_parent/summary.txt``), from
the final timing models of the two blocks. Its hold repairs aim at 50 ps
(*Flow settings*). Its run went on from the synthesis, floorplan and placement
of its run at b8017b3 on 4 cores, which the margin does not change, and its
run time is the 6 minutes of those steps and the 105 minutes from clock-tree
synthesis on. Its detailed routing takes 24.2 GB, nearly all the memory of the
machine, so it must have the machine to itself (*Min-sum parent*).

The syndrome unit and the LLR mapper have two layout runs each with the port
budgets, and neither reached its final report. Both runs of the syndrome unit
were stopped to make room in memory, the first before global routing. The
second run's global route gave -67.3 ps of setup from ``kill_gen`` to
``hard_buf_syndrome_valid``, a net that had no budget of its own then. Both runs of the LLR mapper ended in
detailed routing when the machine ran out of memory, after a global route
with +33.8 ps of setup and +20.2 ps of hold. After synthesis, in the
floorplan report of ``make pnr UNITS=tvn_syn`` with an ideal clock and no
wires, the syndrome unit has +61.4 ps of setup slack under the final budgets,
from ``read_lookup_entry`` to ``fdata_tready``.

Min-sum parent
^^^^^^^^^^^^^^

The parent's core is 431 um square at 30 % utilization. The two slot memory
blocks (138 um square) sit side by side in its lower half, 52 um from each
other and from the core edges, and the datapath block (117 um square) is
centred 59 um above them. The parent's own cells and 18 register files are
placed around the blocks, so its flops are spread over the whole core.

Each block's timing model carries the block's own clock tree as clock-tree path
arcs, from 121 to 147 ps at the fast corner and from 204 to 260 ps at the
slow corner in the datapath, and from 133 to 183 ps and from 219 to 319 ps in
the slot memory. The stock flow reads the slow model at both corners, which at
the fast corner asks 83 to 136 ps too much hold at a block input and makes a
block output as much too late, so the parent reads each block's model of the
corner that it times.

The clock tree of the parent, as the stock flow builds it, routes around the
blocks. On an earlier placement of the parent, with block models taken after
the blocks' global routing, the leaf that clocks the ``decision_s3`` flops of
the soft readout was reached through two wire buffers, which the repair of
long clock nets adds after the tree is balanced, with 178 ps of wire delay at
the fast corner. That leaf received the clock 270 ps after the leaf of the
``decision_s2`` flops that feed it, and hold repair after clock-tree synthesis
stopped at -218.5 ps on that path, with three buffers on it. Built across the
blocks (``-no_obstruction_aware``), the tree keeps its buffers on the direct
path and placement moves each one that lands on a block to the nearest free
site. On those models the worst hold slack before repair rose from -270.4 ps
to -146.0 ps and the total from -88,988 ps to -18,899 ps.

With the final block models the layout starts its hold repair after clock-tree
synthesis at -187.5 ps (total -13,071 ps over 1,552 endpoints) and ends it at
+50.0 ps with 6,470 buffers. Global routing ends with no overflow after 10
extra iterations, and the hold repair after it meets the margin with 43 more
buffers and finds no setup violation. The worst fast-corner hold after
extraction is +2.2 ps, at ``load_app[116]`` of the second slot memory from the
input ``load_llr[58]``, timed with the slot memory's fast model. The clock
reaches that block through two long wires, of 62 ps and 38 ps at the fast
corner. Every other endpoint has +20.7 ps or more. The worst setup path runs
from ``rst_n`` to ``load_ready`` at +110.4 ps, an input-to-output path with
the port delays of the SDC at both ends, because ``rst_n`` reaches every flop
of the parent and closes its ready outputs in reset.

Earlier layouts
^^^^^^^^^^^^^^^

The rows below are of layouts under the earlier SDC, which gave every port of
a unit top 30 % of the period at both ends, so that the two sides of a
boundary did not add up to one cycle. They ran by
``make pnr UNITS=<unit> PNR_CORES=2`` at commits da4adf8 (the first six rows), c4d5e6b (assembler, context manager and scheduler) and 3624b3d
(sequencer). The two min-sum blocks ran side by side by their own targets
(``build/flow_z32_tvn_ms_datapath/summary.txt`` and the same for the slot
memory) at commit fd0112d, and their timing models per corner were written
with the flow configuration of the release. The parent ran by its own target
(``build/flow_z32_tvn_ms_parent/summary.txt``, with both block summaries taken
as made) at commit fddaf51, from those models. Its macros are its 18 register
files and the three block instances. Each unit's RTL, SDC and flow
configuration are those of the release, but the whole units ran before the
hold passes after global routing, which would not have started in any of them.
The write-path encoder ran at commit c639eba with the flow configuration as it
is now, those hold passes included. Cells exclude fill, tap and tie cells. The run time is the wall time of all
steps, and the memory is that of the largest step.

The rebuild unit ran by ``make pnr UNITS=tvn_rbd PNR_CORES=4`` at commit
a805fc4, with its accumulators on register-file macros. Its detailed routing
takes 12.9 GB, so it should not share the machine with another layout. The
sequencer ran by ``make pnr UNITS=tvn_seq PNR_CORES=4`` at commit 34b853b,
with the rebuild tier and the plan file. Its worst setup path at the slow
corner runs from ``rst_n`` to ``peer_req_ready``, port to port under the
port delays, with +30.0 ps. The context manager, the scheduler, the min-sum
core, the output unit, the register block and the statistics unit changed
for the rebuild after their rows here were measured.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup slack, slow / fast corner
     - Hold slack, slow / fast corner
     - Unrouted nets
     - DRC violations
     - Run time, peak memory
   * - Register block (``tvn_regs``)
     - 3,481
     - 0
     - +473.2 / +846.5 ps
     - +58.3 / +18.3 ps
     - 0 of 3,618
     - 0
     - 16 min, 1.9 GB
   * - Tracker (``tvn_trk``)
     - 6,168
     - 4
     - +875.3 / +1,053.3 ps
     - +67.9 / +11.5 ps
     - 0 of 6,741
     - 0
     - 41 min, 2.8 GB
   * - Output unit (``tvn_out``)
     - 6,620
     - 2
     - +736.6 / +993.7 ps
     - +74.0 / +10.1 ps
     - 0 of 7,259
     - 0
     - 42 min, 3.1 GB
   * - LLR mapper (``tvn_llr``)
     - 8,596
     - 4
     - +928.1 / +1,067.1 ps
     - +73.0 / +15.8 ps
     - 0 of 9,456
     - 0
     - 69 min, 4.0 GB
   * - Statistics (``tvn_stats``)
     - 9,210
     - 1
     - +1,207.2 / +1,641.7 ps
     - +84.9 / +18.5 ps
     - 0 of 9,391
     - 0
     - 75 min, 3.8 GB
   * - Write-path encoder (``tvn_enc``)
     - 16,436
     - 0
     - +772.5 / +1,001.2 ps
     - +73.3 / +15.8 ps
     - 0 of 16,487
     - 0
     - 62 min, 8.5 GB
   * - Syndrome unit (``tvn_syn``)
     - 16,770
     - 0
     - +611.9 / +940.3 ps
     - +61.0 / +15.1 ps
     - 0 of 16,945
     - 0
     - 111 min, 5.1 GB
   * - Assembler (``tvn_asm``)
     - 14,161
     - 12
     - +883.0 / +1,053.3 ps
     - +69.3 / +16.7 ps
     - 0 of 15,821
     - 0
     - 95 min, 7.7 GB
   * - Context manager (``tvn_ctx``)
     - 27,674
     - 1
     - +515.3 / +866.1 ps
     - +54.8 / +1.8 ps
     - 0 of 28,173
     - 0
     - 109 min, 8.7 GB
   * - Recovery sequencer (``tvn_seq``)
     - 31,254
     - 12
     - +30.0 / +649.1 ps
     - +78.3 / +16.7 ps
     - 0 of 32,913
     - 0
     - 45 min, 12.3 GB
   * - Scheduler with the bit-flipping decoder (``tvn_sched``)
     - 48,055
     - 7
     - +725.6 / +943.1 ps
     - +65.5 / +6.4 ps
     - 0 of 49,035
     - 0
     - 155 min in two runs, 15.9 GB
   * - Rebuild unit (``tvn_rbd``)
     - 38,459
     - 8
     - +556.5 / +906.6 ps
     - +64.4 / +1.4 ps
     - 0 of 39,339
     - 0
     - 58 min, 12.9 GB
   * - Min-sum datapath (``tvn_ms_datapath``), Z = 32
     - 35,936
     - 0
     - +1,239.9 / +1,716.0 ps
     - +69.6 / +13.5 ps
     - 0 of 36,937
     - 0
     - 69 min, 12.2 GB
   * - Min-sum slot memory (``tvn_ms_slot_memory``), Z = 32
     - 21,603
     - 6
     - +1,628.8 / +1,791.8 ps
     - +82.0 / +0.7 ps
     - 0 of 22,662
     - 0
     - 57 min, 10.6 GB
   * - Min-sum parent (``tvn_ms``), Z = 32
     - 16,684
     - 21
     - +105.1 / +502.9 ps
     - +46.6 / +3.7 ps
     - 0 of 20,751
     - 0
     - 101 min, 22.8 GB

The second run of the scheduler went on from the global route of the first,
which ran out of memory. The worst setup path of the sequencer runs from
``rst_n`` to a ready output (``crc_result_ready``), bound on both sides by the
port delays of the unit top.

Hold after routing
~~~~~~~~~~~~~~~~~~

Both hold repairs aim at the margin of *Flow settings* on estimated parasitics
at both corners, after clock-tree synthesis and after global routing. After
the second, up to four more passes run when legalization and rerouting leave
less than half the margin. Nothing repairs hold after detailed routing.
Routing and extraction took up to 21.4 ps of fast-corner hold at the macro
write pins of the rebuild unit laid out at 20 ps. In the slot memory the worst
fast-corner slack fell from +20.0 ps on global-route wires to -4.5 ps after
extraction at 20 ps, and from +19.5 ps to +3.4 ps at 35 ps, at the write-data
pins of its register files. In the min-sum parent it fell from +20.1 ps to
-16.6 ps at 20 ps, and from +50.0 ps to +2.2 ps at 50 ps, at inputs of a slot
memory block. In the layouts with the port budgets the thinnest fast-corner
endpoints are write-data or write-address pins of register files in the
context manager (+0.4 ps), the rebuild unit (+1.8 ps), the slot memory (+3.4
ps), the output unit (+3.4 ps) and the tracker (+13.5 ps), and in the min-sum
parent an input of a slot memory block (+2.2 ps). In the scheduler (+15.7 ps)
it is an enabled flop that loads its own output through two cells, with launch
and capture on the same clock path, and in the encoder (+16.5 ps) and the
min-sum datapath (+13.4 ps) a flop fed from another flop through one to three
cells. All of these slacks lie on top of the 50 ps clock uncertainty.

Open points
~~~~~~~~~~~

* Fast-corner hold is thin at register-file pins in some units (context
  manager +0.4 ps, rebuild unit +1.8 ps, output unit and min-sum slot memory
  +3.4 ps with the port budgets) and at a slot memory input in the min-sum
  parent (+2.2 ps). A margin of 40 ps stopped the repair of the output unit
  at the buffer limit, and only the rebuild unit (30 ps), the slot memory
  (35 ps) and the min-sum parent (50 ps) have been laid out at a larger
  margin than 20 ps.
* The whole block is not laid out, so its -52.3 ps of hold before clock-tree
  synthesis is repaired only in the unit layouts. Paths between units are
  timed against the port budgets, without the wires between units.
* The syndrome unit and the LLR mapper have no finished layout with the port
  budgets (*Unit layouts*).
* Hold at the pins of the min-sum blocks is checked only in the parent,
  against the timing model of each block at each corner, and never on one
  netlist of the whole core.

Gate-level simulation
---------------------

``make gls`` simulates the Z = 64 netlist written by the synthesis step of
``make pnr-block-synth`` (``1_synth.v``, or ``1_2_yosys.v`` where the flow writes no
``1_synth.v``). ``GLS_NETLIST`` names another netlist. When there is no
netlist the run fails. The netlist is read with the RVT cell models and the
empty physical cells of the ASAP7 platform and with the macro models in
``rtl/macros``. Its top module is renamed, and ``dv/gls/tvn_top.sv`` takes the
place of the RTL top level with the same parameters and ports. It refuses any
build other than Z = 64 with every option. The netlist keeps no bound
checker, so the simulations observe the top-level ports only, as the
top-level testbench does.

.. list-table::
   :header-rows: 1

   * - Run
     - Simulator
     - What it checks
   * - Reset (``tvn_gls_reset_tb``)
     - Icarus
     - Every flop, net and macro word starts unknown. ``rst_n`` is held low
       for one cycle, which is all the *Interface specification* asks for,
       and in a second run for eight cycles, as in the top-level testbench.
       During reset the ten ready, valid and interrupt outputs named in the
       specification must be low from the first edge on. After reset, with
       idle inputs, they must be known in each of 508 cycles, with
       ``cmd_tready`` and ``wr_tready`` high and every valid and ``irq``
       low. An APB read of
       ``ID`` starts in the first cycle after reset and is followed by reads
       of ``BUILD``, ``STATUS`` and ``IRQ_STATUS``, each compared with the
       reset value of the register table. ``out_tlast`` is checked while
       ``out_tvalid`` is high, and ``pslverr`` in the access phase.
   * - Reset without reset
     - Icarus
     - The same run with ``rst_n`` high from the start must see unknown
       control outputs. Otherwise the models did not start unknown, and the
       runs above would prove nothing.
   * - Top-level test
     - Verilator
     - ``tb clean``, ``tb hard``, ``tb write`` and ``tb rebuild`` of the
       top-level testbench, built against the netlist instead of the RTL, with the flops and macro
       words randomized at start.

Verilator 5.052 does not finish elaborating the netlist as it is. On the
release netlist one build was stopped after 25 minutes, and another, with
stage logging, after 20 minutes, still inlining modules. The top-level test is
therefore built from a flat copy. Yosys writes it from the netlist and the
combinational cell models of the platform, with their timing blocks and
primitive tables removed and with the flop model ``dv/gls/tvn_gls_dff.v``,
which behaves as the platform's ``DFFHQx4`` does with known inputs. The
macros stay instances of their models. The copy leaves out the cells whose
outputs drive nothing, 966 of the 226,286 cells of the netlist with the
encoder.

The table gives the runs on the Z = 64 netlist of the block run in the
Synthesis section (commit c639eba, with the encoder), with the testbench of
commit 3df9faa, beside a two-core CI run. Icarus took 50 s to compile the
netlist, Yosys 165 s to write the flat copy and Verilator with its C++
compile 637 s.

.. list-table::
   :header-rows: 1

   * - Run
     - Run time
     - Result
   * - Reset, one cycle
     - 82 s
     - Pass. No control output unknown in 508 cycles, and the four
       registers read their reset values.
   * - Reset, eight cycles
     - 57 s
     - Pass, as above.
   * - Without reset
     - 53 s
     - Control outputs unknown in all 508 cycles, as required.
   * - ``tb clean``
     - 11 s
     - Pass. 48 requests complete OK at tier 0 in 14,079 cycles, with output
       data, completions and counters checked.
   * - ``tb hard``
     - 10 s
     - Pass. 48 requests complete OK in 16,595 cycles, 47 at tier 0 and one
       at tier 1 after the CRC miscorrection that the test plants. Of 45
       decodes, 43 end in the bit-flipping decoder and 2 in the min-sum core
       in up to 6 iterations.
   * - ``tb write``
     - 6 s
     - Pass. 27 write packets are sent, every program beat and completion
       equal to the C model, and the 27 pages read back OK in 9,252 cycles.

Every page of ``tb clean`` takes the zero-syndrome bypass, so that run
covers the syndrome unit, the descrambler, the CRC and the output path of the
netlist, but neither decoder. ``make gls`` therefore runs ``tb hard`` after
it on the same build (``GLS_TB_TESTS``), which brings in both decoders, and
``tb write``, which brings in the encoder. The
build defines ``TVN_GLS``, which leaves out the monitors of ``tb_start_wait``
and ``tb_sweep_wait``, because they probe interfaces inside ``tvn_top`` that
the netlist does not have. Those two tests cannot pass at gate level.

With the rebuild unit the runs were repeated on the netlist of commit
4fb9a2b, and ``tb rebuild`` was added to ``GLS_TB_TESTS``, which brings in
the rebuild unit, the peer reads and the accumulate path. Icarus took 27 s,
Yosys 150 s and Verilator 631 s. Both resets pass and the run without reset
sees unknown control outputs. ``tb clean`` (14,097 cycles), ``tb hard``
(16,613 cycles, 47 requests at tier 0 and one at tier 1) and ``tb write``
(27 packets, 9,270 cycles) pass as before, and ``tb rebuild`` passes with
two rebuilds from 14 peer reads, every rebuilt word equal to the data
written to the lost member, in 34,071 cycles. On the netlist of commit
e7e8087, with the idle flag's register and the read-ID lookup wired from the
port, both resets and the four tests pass again and the run without reset
sees unknown control outputs, in 38 minutes at 7.0 GB beside layouts and a
CI run (Verilator 1,849 s).

After reset ``out_tlast`` stays unknown while ``out_tvalid`` is low, because
it is read from the output skid buffer, whose payload is not reset. The
stream rules allow this. ``pslverr`` is known in every cycle. Some payload
bit of the data, completion, flash command or APB read outputs is unknown in
every idle cycle, which is expected of payload flops without reset.

Formal proofs
-------------

The read tracker proof compares every entry with a reference table,
discard requests included, and closes by k-induction at depth 4. Its
induction step runs on Bitwuzla, because Yices does not finish it once a
discard request compares owners across entries.

The context manager proof follows one request of a watched tag, which the
solver may choose freely, against a reference model of that request. It
closes by k-induction at depth 4 (task ``prove``). The induction step
holds from depth 1 with the invariants below, which are asserted in the
proof harness and proved with the properties. Without them it fails on
``kill_current`` from a context table state that no reset reaches. The
bounded task ``bmc`` checks the same assertions to depth 10, which is
slower but shows a fault on any path of one request as a trace from reset.

.. list-table::
   :header-rows: 1

   * - Invariant
     - State tied to the reference request
   * - ``time_base``, ``deadline_left``
     - ``accept_base`` runs ``BudgetUnit - G`` ahead of ``now``, and an active
       context's deadline less ``now`` equals the cycles the reference has left
   * - ``busy_when_outstanding``, ``active_when_open``, ``context_generation``
     - state and generation of the watched context
   * - ``committed_after_grant``, ``granted_after_answer``,
       ``answer_while_committed``, ``answer_matches_reference``,
       ``response_valid``
     - commit grant, its answer and the committed state
   * - ``completing_status``, ``open_without_cause``
     - status of a completing context against the events that ended it
   * - ``queue_count_bound``, ``queue_tail``, ``queued_once``,
       ``completion_status``
     - the watched tag is in the completion queue or the completion
       register at most once, and only after its finish is sent
   * - ``start_only_active``, ``finish_only_completing``, ``start_registered``,
       ``kill_registered``
     - start and kill registers name the watched request of the right state
       and generation

The reference sets its last-beat flag only while the request is outstanding.
A stray ``done_valid`` in the cycle of an acceptance would otherwise mark the
new request as already delivered.

The proof runs at Z = 120, where G is 124 cycles and budget code 1 fires 4
cycles after acceptance, so the cover task reaches every way a request ends.
Step 0 is the forced reset, and the first command can be taken at step 1.
The table gives the step at which the watched request's completion is taken
in the cover task with ``cpl_tready`` high.

.. list-table::
   :header-rows: 1

   * - Path
     - Completion taken at step
   * - Cancel
     - 5
   * - Commit grant and last output beat
     - 6
   * - Watchdog timeout after acceptance
     - 8

The context manager checker holds all properties of this proof as concurrent
assertions, including the four that were immediate assertions of the proof
only: ``completion_after_end``, ``status_from_first_event``,
``refusal_only_when_ended`` and ``kill_after_cancel_or_timeout``. The
induction invariants read the completion queue's storage and are kept in the
proof harness only.

The context manager proof also follows the accept pulse of the watched tag.
Every acceptance is followed by one pulse in the next cycle with the
command's ``stripe_index`` (``accept_reported``), and no other pulse names
the watched tag (``accept_only_after_acceptance``). The busy bits of the
rebuild unit are free like those of the other seven units. The proof still
closes by k-induction at depth 4.

It also follows failed rebuilds of the watched request. ``rebuild_fail`` is
pulsed exactly in the cycle after an outcome with ``rebuild_failed`` is
applied to the watched context (``rebuild_fail_after_outcome``), and a
completion is uncorrectable from a failed rebuild exactly when its failure
was counted (``rebuild_fail_with_completion``). The invariants
``failed_outcome_uncorrectable``, ``fail_counted_without_grant``,
``completing_outcome_first`` and ``completing_fail_counted`` tie the counted
failure to the completing status. The cover task reaches a counted failed
rebuild at step 5.

The statistics proof follows one counter, whose word the solver chooses among
the 74 listed words of the window, against a reference count. The count is
taken as a read would return it, from the low part, the carry flag and the
high part (zero while the known flag is low). Nothing resets the counter at
the start. Its low part, flags and high part start at any value that a
counter can hold, where a full flag is set only together with the known flag,
a high part of all ones and no waiting carry. The count can therefore start at
0xFFFFFFFF, just below it or just below a carry. The event register starts in step with the
reference, and the carry engine and the read port start idle. Reset, events,
clears and reads are free after that, except that a read and a write never
share a cycle. The proof closes by k-induction at depth 3 (task ``prove``).

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``tracks_reference``
     - The count equals the reference count in every cycle.
   * - ``saturated_holds``
     - A count of 0xFFFFFFFF stays there in every cycle without a clear,
       whatever the events.
   * - ``event_adds_one``
     - Below 0xFFFFFFFF an event adds exactly 1, in the cycle after it
       reaches the unit.
   * - ``clear_zeroes``
     - A write clears the counter and drops the increment that lands in the
       cycle of its strobe.
   * - ``never_decreases``, ``idle_holds``
     - Without a clear or a reset the count never falls, and without an event
       it holds.
   * - ``reset_zeroes``
     - Reset clears the count.
   * - ``read_returns_count``
     - A read returns the count as it stands after its strobe cycle.
   * - ``carry_committed``
     - The lowest waiting carry, in a cycle without a register read or a
       clear of its counter, has reached the register file two cycles later.
   * - ``full_only_known``, ``full_when_high_saturated``,
       ``no_carry_when_full``
     - The flags agree with the high part.

The proof takes as given, for its watched counter, that a low part never
wraps while its own carry waits, and that register reads never strobe in two
cycles running. The carry proof (task ``prove`` of ``tvn_stats_carry``) shows
the first of these. The solver picks one of the 74 counters and follows its
carry from the cycle it is raised. Events of all five groups, clears and
resets are free, the high parts are free, and register reads may strobe in
every second cycle. While a carry waits, each of the other 73 counters leaves
the queue at most once, and the engine takes or drops the lowest waiting carry
in every cycle without a read. A carry is therefore written within 148 cycles,
and its low part stays at or below 148, far short of the 1,023 events of a
wrap (``carry_written_before_wrap``, ``low_bounded``). The bound is taken as
given for another counter only in the cycle that writes its carry, which is
sound because only one carry is written a cycle, and at 147 the proof fails
on ``low_bounded``. It closes by k-induction at depth 2 in 17 s. The register
block proof shows the read spacing (``stats_reads_apart``,
``stats_one_strobe``). Without that spacing the property is false, because a
read in every cycle holds the carry engine for ever. The words outside the
groups, the read data held between reads and the event timing of the
context manager and the scheduler are left to the unit and top-level tests.
The cover task (``cover``) reaches an event and a clear at 0xFFFFFFFF, a carry
that fills the high part, a read of 0xFFFFFFFF and a read just after the low
part wraps. The unit's arrays are mapped to flops before the proof. With array
reads Bitwuzla had not finished a run at depth 4 after ten minutes, and with
the arrays mapped the proof took 19 s (30 s of processor time).

The register block proof follows one of the fifteen counters at 0x040 to
0x064 and 0x074 to 0x084, chosen by the solver, from any count. It proves by
k-induction at depth 2 that an event adds 1 modulo 2^32, so that 0xFFFFFFFF wraps to 0, and
that a write leaves the counter at 0, or at 1 when an event comes in the same
cycle. It also proves that the counter holds otherwise, that reset clears it
and that an APB read of it returns the count without wait states or
PSLVERR. The APB inputs, the events, ``STATUS.IDLE`` and the table read data
are free.

The register block proof also covers the locks of the stripe descriptors. A
write to ``STRIPE_MEMBERS`` d or to a ``STRIPE_MEMBER`` word of d while
``stripe_busy`` d is set, or to ``REBUILD_PAGE_BITS`` while a slot is in use,
gets PSLVERR (``held_descriptor_refused``, ``held_page_bits_refused``). Every
other write to them completes without PSLVERR (``free_descriptor_written``)
and strobes the rebuild unit once, in the next cycle, with the address and
data of the access (``count_written``, ``member_written``,
``page_bits_written``, ``count_index``, ``member_address``,
``page_bits_data``). At most one strobe of ``tvn_rbd_regs_if`` is high in a
cycle (``one_rebuild_strobe``). The proof assumes that an access in wait
states keeps its address and direction, as APB requires, and ties the table
read strobe to such an access (``strobe_only_in_read``). It still closes by
k-induction at depth 2. The cover task reaches a write of the last member
word and a refused member write.

The write-path encoder proof runs the whole unit at Z = 64 with reset in the
first cycle and the AXI4-Stream source rules on the write data port as its
only assumptions. Reset stays free after the first cycle, and so do
``prog_tready`` and ``wcpl_tready``. It closes by k-induction at depth 4 in
a few seconds on Yices.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - Program framing
     - A program packet has exactly 1 + N/128 beats. The start flag is on
       beat 0 only, ``prog_tlast`` on beat N/128 only, and the abort flag on
       a last beat only.
   * - Reset
     - No valid or ready during reset, ``wr_tready`` high in the first cycle
       after it, and the first program header after reset carries the tag of
       the first beat taken after reset.
   * - Completion count
     - ``WRITE_STATUS`` waiting equals the last beats taken less the
       completions taken, and ``wcpl_tvalid`` is high exactly when a
       completion is owed.
   * - Queue rule
     - Headers taken less completions taken never exceeds four, and a header
       is taken only while it is below four.
   * - Data after the last beat
     - No data beat is taken while the last program beat of an earlier packet
       has not been taken.

The induction needs 35 invariants, each asserted, that tie the harness's beat
count and packet counts to the unit's phase, emitter state, beat position,
intake flags and the entries of its program buffer. The harness reads those
signals by name, so a renamed signal stops the proof from elaborating rather
than letting it pass. The program buffer is mapped to flops and split by the
bits that are read, so the codeword bits, which no property reads, fall away.
The cover task drives the inputs as a cooperating source and sink (packets
back to back, a header alone, a packet of one beat, completions taken once
the queue is full), which only adds assumptions. On Bitwuzla it reaches a
packet sent at step 268, an aborted packet at 534, the end of a long packet at
777, a header refused with four packets open at 1,044 and a full completion
queue at 1,069, in about 2.5 minutes. The tag and status of later
completions are left to the unit's checker and the unit test. On copies of
the unit the proof fails for a header limit of five, ``prog_tlast`` on beat
34, a start flag on a codeword beat, an abort flag on every parity beat, a
data beat taken before the last beat has left, a changed header tag, a phase
reset to data, a completion queue of three entries and no completion for an
aborted packet.

The rebuild unit proof runs ``tvn_rbd`` at Z = 8 with its own ports free
apart from the handshake rules of its interfaces. The descriptor RAM is
replaced by a model whose read data is free, so the proof holds for any
table contents. It closes by k-induction at depth 6 on Bitwuzla.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - One owner
     - A slot is granted only while it is free and stays owned until its
       release. A reservation for a tag that already owns a slot is assumed
       away, as the sequencer never makes one.
   * - Release once
     - Every grant is followed by exactly one release.
   * - No release in a transfer
     - A slot is never released while a word of its owner is moving in
       through the accumulate port, a first beat in the release cycle
       included.
   * - Writes into owned slots
     - The accumulator of a slot is written only while the slot is owned.
   * - Busy while owned
     - The busy bits are exactly the tags of the owned slots.
   * - Request gone at a kill
     - A peer request or ``req_fail`` of a killed owner is off the channel in
       the cycle after the kill.

That every peer request belongs to its slot's owner is asserted in
simulation only. In the proof the free accumulate port can send the word of
a member whose request is still on offer, so a slot can finish and be
released under its own request, which the block cannot do because the
output unit only sends words of reads that the sequencer has taken.

The cover task reaches a release after a kill during a transfer, a release
after a failure, and a failure whose release waited for a transfer, all in
slot 0 and within 16 steps. A release after a rebuilt word needs about 85
steps and is not covered.

On a copy of the tree, the statistics proof fails at step 1 when the
counters wrap instead of saturating or the groups ignore the clear, and at
step 2 on ``carry_committed`` when the carry engine never issues. The register
block proof fails at step 1 when its counters saturate instead of wrapping or
ignore the clear, and on ``stats_reads_apart`` when a table read may start
beside a statistics strobe. The carry proof no longer closes when a register
read holds the carry engine for two cycles or when any write holds it, and a
simulation of either copy's proof model (``yosys sim``) fails
``carry_written_before_wrap`` at cycle 2049, when the counter wraps a second
time with its first carry still waiting.

Build and test flow
-------------------

Every target that runs jobs side by side uses ``JOBS`` cores. The default is
the number of cores that ``nproc`` reports, which honours ``taskset``, so
``taskset -c 6,7 make test`` and ``make test JOBS=2`` both run on two cores.
``make lint`` and ``make elab`` start all their builds at once.

``make test`` works in two steps. First every build that a test needs is made
under one make job server of ``JOBS`` jobs, and each Verilator build takes its
C++ compile jobs from that server. The generated sources are written before
any build starts, and a build that fails stops the run before any test, with
its log in ``build/test-prep.log``. The tests then run ``JOBS`` at a time, the
longest first, each with its log in ``build/logs``. The wall time and the
processor time (user and system) of every test are printed, and the run ends
with ``N passed, N failed``.

The Z = 64 top-level tests run once, on the instrumented build
``build/cov_z64/Vtvn_tb_top``, for both ``make test`` and ``make coverage``.
A run of that binary that names no coverage file writes ``coverage.dat``
beside the binary.

Model builds
~~~~~~~~~~~~

Every simulation model is compiled through ccache, with its cache in
``build/ccache``. Paths under the tree are hashed relative to it, so that a
copy of the tree finds the objects of the tree. Verilator 5.052 writes a model
as many C++ files, each compiled on its own (60 for the sequencer model, the
same with ``--output-groups`` 0 or 8), and a rebuild after a change to one
module finds the unchanged files in the cache. Once a model is linked, its
objects, archives and precompiled headers are removed, because they take
hundreds of megabytes a model and a rebuild verilates anew. Before this rule,
the eight model folders measured held 163 to 289 MB each, against 2 to 49 MB
with it.

Every generated file is compiled with the model's precompiled header, which
holds the declarations of all its classes. GCC does not write the same file
twice for one header. Two compiles of the sequencer model's header gave
78,822,518 and 78,822,460 bytes. ccache hashes the precompiled header into the
key of each object that uses it, so a header compiled again instead of taken
from the cache would make every object of the model miss, unchanged ones
included. To avoid this, every model compile runs through
``scripts/objcache.sh``, which writes a checksum beside each precompiled header
(``.gch.sum``), and ccache hashes the checksum in place of the header
(``CCACHE_PCH_EXTSUM``). The checksum covers the compile flags without include
paths and the preprocessed header with its macros (``-E -P -dD``). It is
therefore the same in the tree and in a copy, and it changes with any
declaration or macro. Writing it takes about 0.16 s of processor time per
header, against 3 to 4 s to compile the header.

The table gives the compiles of mutant m03, which rebuilds both sequencer
builds (130 compiles), in a clean clone after ``make -j2 JOBS=2
build-seq_unit``. For the last two rows the two precompiled headers of the
tracker build were compiled once more into the cache (``CCACHE_RECACHE``)
before the row ran. The machine was shared with other builds, so the times are
rough.

.. list-table::
   :header-rows: 1

   * - Checksum
     - Headers compiled again
     - Compiles missed
     - Build of the row
   * - no
     - no
     - 2 of 130
     - 30 s, 26 s processor
   * - no
     - yes
     - 62 of 130 (61 of the tracker build's 66)
     - 49 s, 46 s processor
   * - yes
     - yes
     - 2 of 130
     - 16 s, 14 s processor

A fault that changes a declaration in a generated header also changes the
precompiled header itself, and then every object of its model misses, with or
without the checksum. Mutant m35 of the assembler is such a row, with 23 of its
26 compiles missed. Compiling without precompiled headers would not help,
because every generated file includes every class header, and it raised the
processor time of the sequencer's tracker build from 38 s to 72 s (two jobs,
no cache).

The fast path of every model is compiled at ``-Og`` (Verilator's
``OPT_FAST``), the cold path without optimization, and Verilator's own
library at ``-Os``. This trades run time for build time. In a clean clone
with three jobs, the 30 model builds of ``make test`` took 2,856 s of
processor time at ``-Og`` against 4,390 s at ``-O1`` (with ``-Os`` for the
units that named no level). The 79 test runs took 2,103 s on two cores at
``-Og`` against 1,553 s at ``-O1`` on three, and the Z = 512 runs lost most
(``tb_throughput_z512`` 51 s against 28 s).

Mutant runner
~~~~~~~~~~~~~

``scripts/mutants.py run`` applies each row of ``dv/mutants/table.tsv`` to its
own copy of the committed tree under ``build/mutants``, builds the row's test
and then runs it. Each row holds one core and builds with one job. The copies
share the compiler cache of the tree, so a copy need compile only the units
that its fault changes, or all the units of a model whose generated headers
the fault changes. Each test also runs once without a mutant, ahead of
the rows, and a failure counts as a kill only when that run passes.

A build or a test that runs past the wall-clock limit (``--limit``, 3,600 s
by default) has its process group killed and is reported as a time-out, which
is never a kill. A run that ends as the limit falls due is taken as ended. The
wall time and processor time of the build and of the test are printed for
every row.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``bash .ci/run`` installs galois, and ccache when it is missing, and then runs
lint, elab, formal, test, coverage and the mutants one after the other. It
prints the wall time and processor time of each stage as it ends and again
at the end. The formal stage runs alone, because every proof has a
wall-clock limit.

The table gives two runs with the rebuild, each in a clean clone with an
empty ``HOME``: the eight-core run of commit 8088be8 and the two-core run of
commit c05f476 under ``taskset -c 6,7``, which differs from it only in a
testbench include, a checker assertion and outside-CI targets. The two runs
overlapped, so the eight-core run had six cores to itself for most of its
test stage, and the two-core run started beside a unit layout on four other
cores. Both ran 120 tests, and every stage passed in both.

.. list-table::
   :header-rows: 1

   * - Stage
     - Eight cores, wall
     - Eight cores, processor
     - Two cores, wall
     - Two cores, processor
   * - lint
     - 44 s
     - 249 s
     - 111 s
     - 220 s
   * - elab
     - 13 s
     - 65 s
     - 32 s
     - 64 s
   * - formal
     - 114 s
     - 299 s
     - 201 s
     - 328 s
   * - test
     - 1,173 s
     - 7,089 s
     - 3,472 s
     - 6,336 s
   * - coverage
     - 4 s
     - 3 s
     - 8 s
     - 4 s
   * - mutants
     - 582 s
     - 1,396 s
     - 683 s
     - 1,276 s
   * - Total
     - 1,930 s
     - 9,101 s
     - 4,507 s
     - 8,228 s

The mutant stage grew with the rows of the rebuild unit, whose directed rows
each build a Z = 64 top-level testbench.

Objects are keyed on a checksum of the precompiled header, because a header
compiled again after its objects were stored made every object of its model
miss. A fault that changes a generated header still rebuilds its whole model.

Stress runs outside the test list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stress tests were also run by hand on ``build/cov_z64/Vtvn_tb_top`` with
other seeds (``+seed``). ``tb_stress``, ``tb_stress_soft`` and
``tb_stress_reset`` passed on seeds 111 to 140 (90 runs), and
``tb_stress_reset`` on seed 109. Seed 109 had failed because the test's
channel model returned bursts of reads issued before a reset, which the
*Interface specification*, Reset, forbids of the channel sequencer. The test
now resets its channel model with the block. What the block does with a stale
burst is checked by ``tb_reset`` and ``tb_meet_reset``.

With ``+stress_aggressive=1`` (cancels at completions, faulted and late soft
reads, and in ``tb_stress_reset`` soft waves with resets aimed at soft
decodes), ``tb_stress``, ``tb_stress_soft`` and ``tb_stress_reset`` passed on
seeds 201 to 215, all 45 runs, on the RTL of commit 3624b3d. The longest run
took 583,441 cycles, against the testbench's limit of 5,000,000. Over these
runs the tests sent 149 cancels at a completion and planned 1,617 faulted or
late soft reads, and ``tb_stress_reset`` pulsed 52 resets, 32 of them aimed at
a soft decode. Run two at a time on a loaded machine, a ``tb_stress`` run took
44 to 232 s, a ``tb_stress_soft`` run 32 to 84 s and a ``tb_stress_reset`` run
38 to 197 s. ``make test-tb_stress_aggressive`` runs the same set, and
``STRESS_SEEDS`` names other seeds.

The same mode passed on seeds 216 to 275, all 180 runs, on the release RTL
(commit 1d7fe36). The longest run took 362,440 cycles. These runs sent 656
cancels at a completion and planned 6,554 faulted or late soft reads, and
``tb_stress_reset`` pulsed 221 resets, 108 of them aimed at a soft decode.
Run two at a time on a loaded machine, a ``tb_stress`` run took 51 to 107 s,
a ``tb_stress_soft`` run 28 to 58 s and a ``tb_stress_reset`` run 31 to
113 s.

Seeds 276 to 295 of the same mode passed, all 60 runs, on the same RTL. The
longest run took 371,248 cycles. These runs sent 208 cancels at a completion
and planned 2,128 faulted or late soft reads, and ``tb_stress_reset`` pulsed
68 resets, 36 of them aimed at a soft decode. Run two at a time on a loaded
machine, a ``tb_stress`` run took 56 to 92 s, a ``tb_stress_soft`` run 33 to
47 s and a ``tb_stress_reset`` run 35 to 113 s.

``make test-tb_seeds`` runs other top-level tests on a range of seeds in the
same way, without the aggressive mode. On the same RTL ``tb_random`` and
``tb_random_soft`` passed on seeds 301 to 320 (40 runs), and ``tb_stress``,
``tb_stress_soft``, ``tb_stress_reset``, ``tb_flash_errors``,
``tb_soft_backpressure``, ``tb_stats``, ``tb_clean``, ``tb_erased``,
``tb_hard``, ``tb_retry``, ``tb_uncorrectable``, ``tb_budget_zero`` and
``tb_soft_iter_limit`` passed on seeds 301 to 305 (65 runs).

``tb_random`` and ``tb_random_soft`` were then run on seeds 321 to 350 (60
runs). Of these, 58 passed, and ``tb_random_soft`` on seeds 321 and 325
failed on two faults of the testbench. On seed 321 the drain gave up at its fixed limit of
400,000 cycles while four requests were still in soft tiers, with budgets of
millions of cycles, behind a min-sum core kept busy by failing hard decodes.
On seed 325 the final ``STATUS`` read came 20 cycles after the drain and
found ``IDLE`` low with no busy tag, which the 512-cycle allowance of
``STATUS`` permits. The drain now waits until every busy request is past its
cycle budget, and the final check polls ``STATUS`` for 512 cycles. Both seeds
pass with these changes, seed 321 at 448,223 cycles and seed 325 with
``IDLE`` back 24 cycles after the drain.

An earlier run of this mode stopped ``tb_stress_reset`` on seed 203 at the
scheduler checker's soft response latency just after a short reset. This was
a fault of the checker, which is fixed and covered by
``tb_stress_reset_pulse``.
