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
     - Hard codeword buffers, job queues, loads toward the min-sum core,
       zero-syndrome bypass source, decode results.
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
     - ``slot_free`` tells which slot may be loaded. A start follows a
       complete load. Every decode that is not killed gives a result.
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
