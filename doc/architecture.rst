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
                |                           ms ---> out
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
       command issue.
   * - Syndrome unit
     - ``tvn_syn``
     - Flash data front end, column assembly, syndrome and counts, routing.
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
     - Source arbitration, descrambler, CRC, output buffers, commit, stream.
   * - Registers
     - ``tvn_regs``
     - APB slave, configuration, counters, interrupt.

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
     - Starts the ladder of a request. The context manager sends it only
       when no unit is busy with the tag.
   * - ``tvn_read_alloc_if``
     - seq to ctx
     - ``valid`` asks for a read ID for a tag, generation, read kind and
       tier. ``ready`` with ``read_id`` grants one in the same cycle. The
       context manager counts the read for the request and records the
       tier. ``discard_valid`` sets the discard bit of one read ID.
   * - ``tvn_read_lookup_if``
     - syn to ctx
     - The tracker entry of ``id`` is returned in the same cycle.
       ``free_valid`` frees a read ID at the last beat of its burst.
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
     - Release, bypass or decode of a hard buffer.
   * - ``tvn_decode_result_if``
     - sched to seq
     - One result per decode job that was not killed.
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
       only after its result is taken.
   * - ``tvn_source_if``
     - sched or ms to out
     - A header, then information columns 0 to 63 with ``data_last`` and
       the corrected-bit count on column 63. A header is withdrawn only
       when a kill names its tag and generation.
   * - ``tvn_commit_if``
     - out and ctx
     - One request at a time. The context manager answers every request
       with a one-cycle ``rsp_valid`` within two cycles, granting it only
       to an active context of the same generation. ``done_valid`` marks
       the last output beat of a granted request.
   * - ``tvn_crc_result_if``
     - out to seq
     - The CRC verdict of every codeword that was written into an output
       buffer.
   * - ``tvn_config_if``
     - regs to all
     - Configuration, and the idle flag from the context manager.
   * - ``tvn_table_if``
     - regs to seq and llr
     - Register access to a table. Read data is registered and valid in the
       cycle after ``addr``.
   * - ``tvn_event_if``
     - units to regs
     - One-cycle event pulses for counters and the interrupt.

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
tag is popped. A read is allocated a read ID only for an active context of the
same generation. Otherwise the ID is marked discard at once and not counted.

Recovery sequencer
~~~~~~~~~~~~~~~~~~

Events from the start, read-done, decode-result and CRC-result ports are
arbitrated round-robin into a two-stage pipeline. Stage 1 reads the context
and stage 2 decides and writes it back. An event waits while an event of the
same tag is in stage 1, because that one writes the table only at the end of
stage 2. Room in the job and outcome queues is reserved before an event is
admitted, so the pipeline never stalls. Reads are issued by a separate
round-robin pick over contexts that want a read, followed by the read-ID
request, one cycle to form the command, and a four-entry flash command queue
whose slot is reserved before the read ID is requested. A CRC verdict is also
taken while the decode result is still pending, and the late decode result is
then dropped.

Syndrome unit and LLR mapper
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Columns are assembled from the flash beats and written to the hard buffer,
then each block goes through a two-stage Z-wide rotator into the syndrome
accumulator. At the end of a burst the syndrome rows are copied out, so the
next burst accumulates while they are written to the buffer and counted. Only
one ended burst may wait for its verdict to be taken. A burst that is both
faulted and of the wrong length reports a fault and raises both events. The
LLR tables are held in two copies of a one-read one-write memory, one for
register reads and one for mapping, with a valid bit per word so that words
never written read their reset value.

Decoder scheduler
~~~~~~~~~~~~~~~~~

Each hard buffer is one RAM wrapper instance with its syndrome store. The
lowest free buffer is allocated first, and a buffer freed in one cycle can be
allocated in the next. A hard decode streams the 72 columns to the mapper
through a column reader with a three-entry skid buffer, frees the buffer and
starts slot H. The bypass source uses a second reader, so a bypass and a load
can run at once from different buffers. A kill that arrives while a job is
loading lets the load finish and the slot start, and the scheduler drops that
job's result.

Bit-flipping decoder
~~~~~~~~~~~~~~~~~~~~

``tvn_bf`` sits inside the scheduler when ``EnableBitFlip`` is set, and every
hard decode goes to it first. It loads the 8 Z syndrome bits of the read from
the buffer's syndrome store and never reads the codeword itself, because its
score needs only whether a bit has flipped, which the flip mask holds. A
column is decided in stage 1 and its flips land in the syndrome at the end of
stage 3, so they are seen exactly D = 4 decided columns later. Each pass takes
75 cycles, three of them spent counting the syndrome weight. The parity solve
rotates the residue by the weight-3 column's shift and runs the dual-diagonal
chain one column a cycle. Two flip-mask sets let the readout of one codeword
overlap the decode of the next. A success is offered on the bypass source
with each column xored with its mask column, and the mask set is released
after the readout. A failure sends the buffer on to the min-sum core
unchanged.

Min-sum core
~~~~~~~~~~~~

The read-to-write lag P is 42 cycles. The schedule ROM orders the 273 blocks
of an iteration into 314 cycles, 41 of them idle, so that no column is read
while a write of it is pending (two layers back and across the iteration
wrap) and the APP, edge-sign and Q-buffer accesses of a cycle never meet in
one bank. ``scripts/gen_schedule.py`` checks this by replaying the ROM through
its cycle model, and the core refuses to elaborate when its own lag differs
from the ROM's. The two layer-minimum buffers are read in full every cycle, so
they are double-buffered registers. The readout sends parity columns 64 to 71
first so that the corrected-bit count is complete with column 63. Once the
output unit has taken a readout's header, the readout runs to its last column
even after a kill.

Output unit
~~~~~~~~~~~

The CRC runs over all K bits and is compared with the CRC-32 residue
0xC704DD7B, which equals comparing the computed CRC with the stored one.
Descrambling and the buffer write take one stage, the data part of the CRC
update the next, then a 32-bit loop stage. The first output beat follows the
grant by three cycles, and ``done_valid`` follows the last beat by one. A
source is admitted only while the two-entry verdict queue has room, and never
in a cycle with a kill pulse. A kill while a commit request is outstanding is
left to the grant or refusal.

Registers
~~~~~~~~~

Table reads take one wait state and every other access none.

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
     - 2 x (64 x 512)
     - RAM wrapper, 2 ``fakeram7_64x256`` tiles each
   * - APP, edge signs, channel signs, Q buffer
     - per slot, banked as in the plan
     - RAM wrappers
   * - Layer minimum buffers
     - 2 x 6,656 bits
     - flops, read in full every cycle
   * - LLR tables
     - 2 x (168 x 32)
     - one-read one-write wrapper
   * - Context tables, read tracker, retry table
     - under 4,096 bits each
     - flops
