Interface specification
=======================

Taveuni-LDPC is seen through nine interfaces: a command stream from firmware, a
flash command port and a flash data stream toward the channel sequencer, an
output data stream toward host DMA, a completion stream, a write data stream
from the host, a program data stream toward the channel sequencer, a write
completion stream, and an APB register slave with one interrupt line.
Everything below is observable at these ports and is enough to build a
reference model and a testbench. Decoding arithmetic
is specified in the companion document, *Decoding specification*.

All ports are synchronous to ``clk``. ``rst_n`` is a synchronous, active-low
reset. The block has one clock domain.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Z``
     - 512
     - Circulant size. 512 for the product, 64 for layout and most tests.
   * - ``EnableBitFlip``
     - 1
     - Builds the bit-flipping front decoder.
   * - ``EnableTracker``
     - 1
     - Builds the read-level tracker, the valley-search tier and the die
       offset history.
   * - ``EnableStats``
     - 1
     - Builds the statistics counters.

The codeword has N = 72 Z bits and K = 64 Z information bits. A flash burst is
N/128 beats (288 at Z = 512, 36 at Z = 64) and an output transfer is K/128
beats (256 and 32).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 320 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``cmd_tvalid``, ``cmd_tready``
     - in, out
     - 1
     - Command stream handshake.
   * - ``cmd_tdata``
     - in
     - 128
     - One command per beat.
   * - ``fcmd_valid``, ``fcmd_ready``
     - out, in
     - 1
     - Flash command handshake.
   * - ``fcmd_read_id``
     - out
     - 5
     - Read ID. The burst that answers carries it in ``fdata_tid``.
   * - ``fcmd_die``
     - out
     - 5
     - Die.
   * - ``fcmd_page_addr``
     - out
     - 24
     - Page address within the die.
   * - ``fcmd_cw_index``
     - out
     - 2
     - Codeword within the page.
   * - ``fcmd_page_type``
     - out
     - 3
     - Page type, coded as in the command.
   * - ``fcmd_offsets``
     - out
     - 120
     - Signed 8-bit offset of read level k (1 to 15) in bits 8k-1 to 8k-8.
   * - ``fdata_tvalid``, ``fdata_tready``
     - in, out
     - 1
     - Flash data handshake.
   * - ``fdata_tdata``
     - in
     - 128
     - Codeword bits, bit i of beat b is codeword bit 128 b + i.
   * - ``fdata_tid``
     - in
     - 5
     - Read ID of the burst. Held for the whole burst.
   * - ``fdata_tlast``
     - in
     - 1
     - Last beat of the burst.
   * - ``fdata_tuser``
     - in
     - 1
     - Read fault. Set on any beat, it marks the whole burst as faulted.
   * - ``out_tvalid``, ``out_tready``
     - out, in
     - 1
     - Output data handshake.
   * - ``out_tdata``
     - out
     - 128
     - Corrected information bits, bit i of beat b is information bit 128 b + i.
   * - ``out_tid``
     - out
     - 5
     - Tag of the request.
   * - ``out_tlast``
     - out
     - 1
     - Last beat of the request (beat K/128 - 1).
   * - ``cpl_tvalid``, ``cpl_tready``
     - out, in
     - 1
     - Completion handshake.
   * - ``cpl_tdata``
     - out
     - 64
     - One completion per beat.
   * - ``wr_tvalid``, ``wr_tready``
     - in, out
     - 1
     - Write data handshake.
   * - ``wr_tdata``
     - in
     - 128
     - Header beat or user data of a write packet (see *Write path*).
   * - ``wr_tlast``
     - in
     - 1
     - Last beat of the write packet.
   * - ``prog_tvalid``, ``prog_tready``
     - out, in
     - 1
     - Program data handshake.
   * - ``prog_tdata``
     - out
     - 128
     - Header beat or codeword bits of a program packet, bit i of codeword
       beat b is codeword bit 128 b + i.
   * - ``prog_tlast``
     - out
     - 1
     - Last beat of the program packet (codeword beat N/128 - 1).
   * - ``prog_tuser``
     - out
     - 2
     - Start flag (bit 0) and abort flag (bit 1).
   * - ``wcpl_tvalid``, ``wcpl_tready``
     - out, in
     - 1
     - Write completion handshake.
   * - ``wcpl_tdata``
     - out
     - 16
     - One write completion per beat.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control.
   * - ``paddr``
     - in
     - 13
     - Byte address. Bits 1 and 0 are ignored.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB data.
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB response.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled event is pending.

Every stream follows the AXI4-Stream rules. Once asserted, a valid stays high
with stable payload until the transfer is taken. The flash command port obeys
the same rule.

Reset
-----

While ``rst_n`` is low, ``cmd_tready``, ``fdata_tready``, ``wr_tready``,
``pready``, ``fcmd_valid``, ``out_tvalid``, ``cpl_tvalid``, ``prog_tvalid``,
``wcpl_tvalid`` and ``irq`` are low, so no transfer happens on any port. In
the first cycle after ``rst_n`` returns high ``cmd_tready``, ``wr_tready`` and
``pready`` are high and every register holds its reset value. Reset ends every
request without a completion, frees every read ID, soft-read buffer, sweep
slot and rebuild slot, clears the offset history, every counter and the stripe
descriptors' member counts, and clears ``REBUILD_PAGE_BITS``. What it does to
a write in flight is given in *Write path*.

The channel sequencer keeps its own state. It must be reset or flushed
together with the block, so that no burst of a read issued before the reset
is returned after it. The outcomes and counters in this specification assume
a channel sequencer that keeps this rule.

The block does not rely on the rule alone. A stale burst whose read ID is
not allocated is dropped as an unknown ID. A stale burst on a read ID that a
new read holds is taken as the burst of that read. It carries another page,
so it normally fails the CRC through the scrambler seed and counts as a
failed attempt, but a read fault, a wrong length or an erased page counts as
it would for that read. When the read ID is allocated while a stale burst is
being taken, the burst may be dropped as an unknown ID or taken as the new
read's burst. The new read's own burst then finds its read ID free or held by
a later read. Every accepted read still gets exactly one completion within
its cycle budget.

Command
-------

A command is one 128-bit beat. Reserved bits are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 7:0
     - ``opcode``
     - 0x01 read, 0x02 cancel. Any other value is an unknown opcode.
   * - 12:8
     - ``tag``
     - Request tag, 0 to 31.
   * - 20:16
     - ``die``
     - Die, 0 to 31 (read only).
   * - 26:24
     - ``page_type``
     - Page type (read only). A read with value 7 is an unknown opcode.
   * - 30:28
     - ``wl_group``
     - Wordline group, selects the LLR table (read only).
   * - 55:32
     - ``page_addr``
     - Page address (read only).
   * - 65:64
     - ``cw_index``
     - Codeword within the page (read only).
   * - 77:72
     - ``retry_budget``
     - Reads allowed after the first (read only).
   * - 95:80
     - ``cycle_budget``
     - Cycle budget code C (read only). The budget is B = 64 (C + 1) cycles.
   * - 96
     - ``stripe_enable``
     - The page is a member of a stripe, so the request may be rebuilt
       (read only).
   * - 103:100
     - ``stripe_index``
     - Stripe descriptor of the page, 0 to 15 (read only).

``cmd_tready`` is high whenever the block is out of reset. Commands are taken
one per cycle and are never held for lack of a context. A cancel uses its
opcode and tag only. Every other bit of a cancel is ignored, page type 7
included.

Page types and read levels
~~~~~~~~~~~~~~~~~~~~~~~~~~

A TLC cell stores one of 8 states and a QLC cell one of 16, numbered from the
lowest threshold voltage. Read level k lies between states k - 1 and k. The
erased state 0 reads as 1 on every page. A page bit is 1 in state 0 and
toggles at each read level of its page, so adjacent states differ in one bit.

.. list-table::
   :header-rows: 1

   * - Code
     - Page type
     - Read levels
   * - 0
     - TLC lower
     - 3, 7
   * - 1
     - TLC middle
     - 2, 4, 6
   * - 2
     - TLC upper
     - 1, 5
   * - 3
     - QLC lower
     - 1, 3, 5, 11
   * - 4
     - QLC middle
     - 2, 8, 13, 15
   * - 5
     - QLC upper
     - 4, 7, 9, 14
   * - 6
     - QLC top
     - 6, 10, 12

The levels of a page type are numbered in increasing order as its page levels
0 to 3. A read applies offset ``fcmd_offsets`` for level k to the nominal
position of level k. The block drives zero for every level outside the page
type. The offset unit is one step of the channel sequencer's read-level DAC, and
a positive offset raises the read level.

Flash command
-------------

The block sends one flash command per read. The read ID is allocated when the
command is formed and names the burst that answers. A command whose read ID
has been allocated is always sent, even when its request has been cancelled
or has timed out, and its burst is then dropped on arrival. The flash
commands of one request are sent in the order their read IDs are allocated.
At most 32 reads are outstanding, one per read ID. A read ID is free again
once the last beat of its burst has been taken.

Offsets by tier:

.. list-table::
   :header-rows: 1

   * - Tier
     - Offsets of the page levels
   * - 0, hard read
     - The die's offset history (zero without the read-level tracker).
   * - 1, table retry, entry e
     - Byte i of retry-table word (page type, e) for page level i.
   * - 2, sweep read of page level l, step i
     - Page level l at c_l + (i - floor(S/2)) ``SWEEP_STEP``, every other
       page level at its centre c. The centre is the tier 0 offsets.
   * - 2, valley read
     - The valley offsets found by the sweep.
   * - 3, soft read r = 0 to 2
     - Every page level at c + (r - 1) ``SOFT2_STEP``.
   * - 4, soft read r = 0 to 6
     - Every page level at c + (r - 3) ``SOFT3_STEP``.

S is ``SWEEP_STEPS`` clamped to 2 to 15, and i runs from 0 to S - 1. The
centre of a soft tier is the valley offsets when tier 2 delivered them, and
the tier 0 offsets otherwise. Every sum saturates to -128 and 127. The sweep
reads are sent page level by page level, step by step, and the reads of a
soft tier in order of r, but they may be answered in any order.

Flash data
----------

Each read is answered by one burst of N/128 beats with ``fdata_tid`` equal to
the read ID and ``fdata_tlast`` on the last beat. The channel sequencer may
return bursts in any order. A burst is wrong-length when ``fdata_tlast`` comes
before beat N/128 - 1, or does not come on it. In the second case the block
consumes beats up to and including the next ``fdata_tlast``.

The read ID of a burst is looked up when its first beat is taken, and the
whole burst belongs to what it found there. A burst whose first beat finds
its read ID free is an unknown-ID burst to its last beat, even when a read
takes that ID before then, and that read is answered by a later burst.

``fdata_tready`` may be low while a hard codeword buffer is needed and none is
free. It never waits on the output stream directly.

At Z = 64 a beat of a hard or sweep burst holds two columns and up to eight
blocks of the base matrix, so such a burst is taken at one beat in eight
cycles over its 32 information beats and in about 270 cycles in all. Soft
bursts and dropped bursts are taken at up to one beat a cycle.

Output data
-----------

A successful request sends exactly K/128 beats with ``out_tid`` equal to its
tag and ``out_tlast`` on the last, back to back apart from ``out_tready``. The
beats of different requests never interleave. The data is the descrambled
information word, including its CRC-32 in the last 32 bits. Only data whose
CRC passes is ever sent, and its codeword has a zero syndrome.

Completion
----------

Every accepted read command gets exactly one completion, in any order across
tags. For a request with status OK the completion follows the last data beat.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 4:0
     - ``tag``
     - Request tag.
   * - 10:8
     - ``status``
     - 0 OK, 1 uncorrectable, 2 erased, 3 timeout, 4 cancelled.
   * - 14:12
     - ``tier``
     - Highest ladder tier entered. 6 for uncorrectable.
   * - 21:16
     - ``iterations``
     - Min-sum iterations, or bit-flipping passes, of the decode that
       delivered the data. Zero for the zero-syndrome bypass and for every
       status other than OK.
   * - 30:24
     - ``reads_used``
     - Flash commands sent for the request, the peer reads of a rebuild
       included. The count saturates at 127.
   * - 47:32
     - ``corrected``
     - Bits of the codeword that the decoder changed against the channel
       hard decision. Zero unless the status is OK.
   * - 63:48
     - reserved
     - Zero.

For timeout and cancelled completions, ``tier`` and ``reads_used`` report the
progress made up to the completion. A flash command allocated in the cycle
the cancel or timeout takes effect is still sent but is not counted. A tier
is entered when its first read is allocated, so ``tier`` is the tier of the
last read counted in ``reads_used``. A request that is waiting for a soft
buffer or a sweep slot when it is cancelled or times out has not entered
that tier. Neither figure exceeds what the same request would reach without
the timeout or cancel.

Requests
--------

A read command for an idle tag is accepted. Its context is loaded with the
command fields and a new generation, and its cycle budget starts in the cycle
the command is taken. The tag is busy from then until its completion beat is
taken on the completion port. A read or cancel command taken in that same
cycle still finds the tag busy.

The request climbs the recovery ladder below until a tier delivers data that
passes its CRC, the page is found erased, the ladder runs out, or the request
is cancelled or times out.

.. list-table::
   :header-rows: 1

   * - Tier
     - Reads
     - Action
   * - 0 hard
     - 1
     - One read at the die's history offsets, hard decode.
   * - 1 table retry
     - 1 each
     - Reads at retry-table entries 0, 1, ... of the page type, each decoded
       hard, at most ``RETRY_ENTRIES`` of the page type.
   * - 2 valley search
     - L S + 1
     - A sweep of S reads for each of the L page levels, then one read at
       the valley offsets, decoded as a hard read. Built with the read-level
       tracker only.
   * - 3 soft 2-bit
     - 3
     - Three reads merged into a count per cell, soft decode.
   * - 4 soft 3-bit
     - 7
     - Seven reads merged into a count per cell, soft decode.
   * - 5 rebuild
     - see *Parity rebuild*
     - The codeword is rebuilt from the other members of its stripe. Only
       for a command with ``stripe_enable`` while ``REBUILD_CONFIG.ENABLE``
       is 1.
   * - 6 uncorrectable
     - 0
     - Completion with status uncorrectable.

A request may send at most 1 + ``retry_budget`` reads. Tier 0 always runs.
Table retry uses as many entries as the remaining budget allows. A later tier
that needs more reads than remain is skipped and the ladder tries the next.
The ladder reaches its end when no remaining tier fits or all have failed.
There a request enters tier 5 when its command has ``stripe_enable`` and
``REBUILD_CONFIG.ENABLE`` is 1, and completes uncorrectable at tier 6
otherwise. A failed rebuild also ends at tier 6. The reads of tier 5 do not
count against the retry budget.

Each hard read is handled in order as follows.

#. A faulted or wrong-length burst is a failed attempt.
#. A page whose zero count is at most ``ERASED_THRESHOLD`` is erased. The
   request completes as erased at once.
#. A codeword with a zero syndrome skips decoding.
#. Otherwise the codeword is decoded. With the bit-flipping decoder built it
   decodes first. When it succeeds, its result goes to the CRC check, and the
   min-sum core is not tried on that read. When it fails, or without it, the
   min-sum core decodes the read. A min-sum decode that stops at its
   iteration limit without a codeword is a failed attempt.
#. The information bits are descrambled and the CRC is checked. A CRC failure
   is a failed attempt. A pass sends the data and completes the request as OK.

A failed attempt moves the request to its next read, within its tier or in
the next tier. When one read of a multi-read tier (valley search or a soft
tier) fails, the other reads of that tier are marked discard, so their bursts
are dropped on arrival, and the tier's buffer is released only after any
burst being written into it has ended. No read of one tier is ever merged
into another tier or into another request's buffer.

A request has at most 8 reads outstanding. A read is outstanding from the
cycle its read ID is allocated until its burst has ended or it is marked
discard.

Soft reads
~~~~~~~~~~

A soft tier reserves one of two soft-read buffers before its first read is
sent. A request that finds both buffers held waits at that point of its
ladder, and its cycle budget keeps running. Each burst of the tier adds its
bits to the count of each cell, so the count of a cell is the number of the
tier's reads in which it read as 1 (0 to 3 for a 2-bit soft read, 0 to 7 for
a 3-bit soft read). The order of arrival does not matter. A burst with a read
fault or of the wrong length fails the tier. When every read of the tier has
arrived, the counts are mapped through the LLR table of depth 1 or 2 and
decoded by the min-sum core. The decode stops on success or at the iteration
limit of its depth (``ITER_LIMITS``). A failed decode, or a CRC failure after
it, fails the tier. The channel hard decision of a cell, against which
``corrected`` is counted, is the sign of its LLR (*Decoding specification*,
LLR mapping). Erased-page detection and the zero-syndrome bypass apply
to hard reads only.

A soft decode gives way to hard decodes. A hard codeword that reaches the
min-sum core during a soft decode is decoded at the next iteration boundary,
and the soft decode resumes afterwards from where it stopped. The load of a
soft codeword into the core, at most 72 column cycles, is not interrupted.

Valley search
~~~~~~~~~~~~~

Tier 2 reserves one of two sweep slots before its first read is sent, with
the same waiting rule as a soft buffer. For every sweep read with the right
length and no fault the block counts the one bits of the codeword and its
syndrome weight (the number of unsatisfied checks of the 8 Z). For page
level l the bins are b_i = abs(ones(i + 1) - ones(i)), i = 0 to S - 2, where
ones(i) is the count of sweep read i of that level. Bin i qualifies when
0 < i < S - 2 and b_i + ``SWEEP_MARGIN`` is below both b_(i-1) and
b_(i+1), so a flat level never qualifies, even with a margin of 0. The
valley offset of the level is that of the qualifying bin with the smallest
b_i, the lowest i on a tie, at c_l + (i - floor(S/2)) ``SWEEP_STEP`` +
floor(``SWEEP_STEP`` / 2), computed exactly and saturated once. When no bin
qualifies, it is the offset of the level's sweep read with the lowest
syndrome weight, and c_l when several reads share the lowest weight. With S
below 4 no bin has two neighbours, so the syndrome weight decides. Once every
sweep read has arrived, the valley read is sent at these offsets.

Offset history
~~~~~~~~~~~~~~

The block keeps one offset per read level for each die, zero after reset.
A request that completes OK from its own read of tier 1 to 4 writes the
offsets of that read into its die's entry, at the read levels of its page
type (for a soft tier, the centre of the tier). The write is made before
the completion is presented, so a read command accepted after that
completion has been presented uses the new offsets in its tier 0 read. A
request accepted earlier may use the old or the new offsets. When two
requests of one die complete OK close together, which of their offsets
remain in the history is free. A rebuilt request and the peer reads of a
rebuild never write the history, and neither does a request that completes
uncorrectable, erased, timed out or cancelled. Without the read-level
tracker the history stays zero and tier 2 is skipped.

Cycle budget
------------

The budget is B = 64 (C + 1) cycles, 64 to 4,194,304. The guard is
G = K/128 + 64 cycles (320 at Z = 512, 96 at Z = 64). The watchdog of a
request fires B - G cycles after acceptance, or at once when B is at most G.
When it fires before the request has been committed for output, the request
completes with status timeout and sends no data. A request is committed when
the context manager grants its output, which is asked for only while the
output stream is free, and its first data beat follows within four cycles.

Every completion beat is presented no later than B cycles after its command
was taken, provided ``out_tready`` and ``cpl_tready`` are high throughout.
Cycles in which either is low may add to that bound one for one.

Tier 0 and tier 1 reads of other requests delay the start of a request's
ladder by a bounded number of cycles (the start wait bound in
*Microarchitecture*, Record hold), so retry traffic alone cannot hold a
request at its start until its watchdog fires. That bound runs between two
events inside the block and does not show at the ports, because a request's
first flash command can also wait for a free read ID, which with 32 reads
outstanding comes only when a burst ends. The ports promise only the cycle
budget. In turn, a tier 0 or tier 1 flash command can be sent a few cycles
later while such a start or a sweep result waits.

A watchdog takes effect on its request in the cycle it fires. A cancel of a
busy tag takes effect on its request 1 to 8 cycles after its command beat is
taken. A cancel taken at least 9 cycles before the watchdog fires therefore
wins over it, and a cancel taken in the cycle the watchdog fires or later
loses to it.

Meeting requests
----------------

The table gives the outcome wherever two events meet on one tag, read ID or
resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Read command on a busy tag
     - Dropped, ``BUSY_TAG_COUNT`` incremented, interrupt event 0, no
       completion. The request in flight is not affected.
   * - Unknown opcode, or a read with page type 7
     - Dropped, ``BAD_OPCODE_COUNT`` incremented, interrupt event 1.
   * - Cancel on an idle tag
     - Dropped, ``IDLE_CANCEL_COUNT`` incremented.
   * - Cancel on a request not yet committed
     - Completion with status cancelled, no data. Its flash reads still
       outstanding are dropped on arrival.
   * - Cancel on a committed or completing request
     - No effect. The request completes normally.
   * - Cancel against commit
     - The order is free. The request completes either as OK with all its
       data beats or as cancelled with none. If a data beat of the request
       was taken before the cancel, it completes as OK.
   * - Timeout against commit
     - The order is free, with the same two outcomes as above. A committed
       request is never timed out.
   * - Cancel and timeout together
     - The first to take effect wins (see *Cycle budget*). When both take
       effect in one cycle, either may win. The completion is cancelled or
       timeout, never both.
   * - Tag reused after its completion
     - Accepted. Reads of the previous request still outstanding are dropped
       on arrival. The new request issues its first read once every buffer
       and job of the previous one has been released. Its budget runs from
       acceptance all the same.
   * - Burst with an unknown or free read ID
     - Consumed and dropped, ``UNKNOWN_ID_COUNT`` incremented, interrupt
       event 2. A read fault or wrong length on it counts nothing more, and
       a wrong-length one is consumed up to its ``fdata_tlast``.
   * - Burst of a cancelled or timed-out request
     - Consumed and dropped. Its read ID is freed at the last beat.
   * - Burst of the wrong length
     - Failed attempt, ``BAD_LENGTH_COUNT`` incremented, interrupt event 3.
       The read ID is freed at the burst's last beat.
   * - Burst with a read fault
     - Failed attempt, ``READ_FAULT_COUNT`` incremented, interrupt event 4.
   * - Zero syndrome or decoder success, then CRC failure
     - Failed attempt, ``MISCORRECTION_COUNT`` incremented, interrupt event 5.
   * - Configuration write while busy
     - PSLVERR, the register keeps its value.
   * - APB access to an unmapped address
     - PSLVERR, read data zero.
   * - Two events of one cycle on the interrupt status
     - Both bits are set. A W1C write and a new event on the same bit in the
       same cycle leave the bit set.
   * - Read fault or wrong length in a valley-search or soft tier
     - The tier fails. Its other reads are marked discard and their bursts
       dropped, its buffer or slot is released after any burst being written
       into it has ended, and the ladder goes on with the next tier that fits.
   * - Soft tier or valley search while both buffers or slots are held
     - The request waits for one to be released. Its budget keeps running,
       so it can time out while waiting. When several requests wait, the
       order in which they are served is free.
   * - Cancel or timeout during a soft read, sweep or soft decode
     - Completion with status cancelled or timeout. The request's buffer or
       slot is released after any burst being written into it has ended, its
       decode is dropped at the next iteration boundary or during its load,
       and its outstanding reads are dropped on arrival.
   * - Statistics counter write and a completion
     - The clear takes effect one cycle after the write's access phase. A
       completion whose beat is taken in the access cycle or later is counted
       after the clear, and an earlier one is cleared. The order of a clear
       and a decode that ends around it is free.
   * - Statistics read and a completion
     - The value includes every completion taken before the access phase.
       Completions taken during the two wait cycles may or may not be
       included.
   * - Idle register write in the cycle a read command is taken
     - The write is accepted, and the new request uses the new value.
   * - Read fault or wrong length on a burst that is dropped
     - A burst of a read marked discard, of a cancelled or timed-out
       request, or with an unknown read ID, counts no read fault and no wrong
       length. When the cancel or timeout falls within the burst, whether it
       counts is free. A peer burst of a failed rebuild counts nothing when
       its first beat is taken after the completion is presented, and may
       count when it begins earlier.

Parity rebuild
--------------

Firmware can place the pages of a stripe on different dies, at the same page
within their blocks, with one member holding the XOR of the other members'
user bits (the first K - 32 bits of the information word). That member is an
ordinary page with its own CRC, written through the write path or by any
other writer. When the ladder of a request whose command names a stripe
fails, tier 5 reads the same codeword of every other member, decodes and
checks each as a hard read, and returns the XOR of their information words
as the request's data, CRC checked like any other data.

Stripe descriptors
~~~~~~~~~~~~~~~~~~

The block holds 16 stripe descriptors. Descriptor d has a member count M
(``STRIPE_MEMBERS`` d) and, for each member m = 0 to M - 1, a die D_m and a
block address B_m (``STRIPE_MEMBER`` (d, m)). A descriptor is valid when M is
2 to 32. Reset sets every member count to 0, so every descriptor is invalid
until it is written. The member words are not reset.

``REBUILD_PAGE_BITS`` gives P, the number of low page-address bits that
select the page within a block, used clamped to 24. With mask = 2^P - 1 and
the request's die and page address A:

- the page address of member m is (B_m AND NOT mask) OR (A AND mask);
- member m is the lost member when D_m equals the request's die and
  B_m AND NOT mask equals A AND NOT mask.

Every descriptor has a 24-bit write count, readable in ``STRIPE_MEMBERS``.
Every accepted write to ``STRIPE_MEMBERS`` d or to a ``STRIPE_MEMBER`` word of
descriptor d advances the count of d by one, and every accepted write to
``REBUILD_PAGE_BITS`` advances all sixteen. The count wraps. When a read
command is accepted, the count of the descriptor named by its
``stripe_index`` is sampled for the request.

Rebuild
~~~~~~~

A request enters tier 5 at the end of its ladder as given in *Requests*. It
first takes one of two rebuild slots. A request that finds both slots held
waits, and its cycle budget keeps running. When several requests wait, the
order in which they are served is free.

When the request takes a slot, the rebuild ends at once in a stripe
mismatch if the descriptor is not valid, if its write count differs from the
request's sample, or if a write to the descriptor or to
``REBUILD_PAGE_BITS`` is accepted in that cycle. Otherwise the block goes
through the members in order. Each member other than the lost member is a
peer. A peer is read at the request's page type and codeword index, at its
own die and page address, and decoded with the LLR table of the request's
wordline group. Its first read uses the offset history of its own die as it
stands when its read ID is allocated. However long ``fcmd_ready`` is low, at
most three other flash commands are taken on the flash command port between
that allocation and the read's own command. A history write made before the
fourth flash command ahead of the read is taken is therefore seen, and a
later one may or may not be. Each failed attempt of a peer (read fault, wrong
length, a min-sum decode stopped at its limit or a CRC failure) is followed
by a read at the next retry-table entry of the page type, e = 0, 1, ..., so
a peer has at most 1 + R reads, with R the smaller of ``PEER_RETRIES`` and
``RETRY_ENTRIES`` of the page type, each clamped to 8. Each peer read is
handled as a hard read (*Requests*): the zero-syndrome bypass, the
bit-flipping decoder and the min-sum core at the hard iteration limit, and
the descrambler with the peer's own die, page address and codeword index.
Errors of peer bursts are counted as for any read. First reads are sent in
member order. Reads of different peers may be outstanding together and their
answers may arrive in any order. The request's limit of 8 reads outstanding
holds for peer reads.

When every peer has passed its CRC and exactly one member was found lost,
the rebuilt word is the XOR of the information words of the n = M - 1 peers.
When n is even, the CRC of K - 32 zero user bits (CRC-32 as in *Codeword*,
over all-zero data) is XORed into its last 32 bits, so that the word carries
the CRC of its own user bits when every peer was clean. The rebuilt word is
CRC checked. On a pass it is sent as the request's data with a completion of
status OK, ``tier`` 5, ``iterations`` 0 and ``corrected`` 0, and
``reads_used`` counts the request's own reads and every peer read. Data that
fails the CRC is never sent.

The rebuild fails, and the request completes uncorrectable at tier 6 with no
data, when:

- a peer is found erased (its zero count at most ``ERASED_THRESHOLD``);
- a peer fails all of its 1 + R reads;
- the stripe mismatches, at entry as above, or because the number of members
  found lost is not exactly one;
- the rebuilt word fails its CRC.

A stripe mismatch increments ``STRIPE_MISMATCH_COUNT`` and raises interrupt
event 8. A rebuilt word that fails its CRC increments ``REBUILD_CRC_COUNT``
and raises interrupt event 9, and is not counted as a miscorrection. Every
failed rebuild increments ``REBUILD_FAIL_COUNT``. A mismatch in the lost
count is found once every member has been looked at, or earlier once two
members are lost, so how many peer reads of such a request are sent and
counted in ``reads_used`` is free. When a mismatch and a failed peer could
both end a rebuild, whichever is found first ends it, and only a mismatch
that ends it is counted as one. Peer reads still outstanding when a rebuild
ends are dropped on arrival. The ``reads_used`` of a failed rebuild counts
every flash command of the request, except that a peer read allocated in the
cycle the failure is decided may or may not be counted.

A peer decode is counted in the statistics like any decode. A peer that
fails its CRC after a zero syndrome or a decoder success is counted as a
miscorrection with interrupt event 5. The CRC of the rebuilt word guards the
block's own accumulate path. Because the CRC is affine, the XOR of clean
peer words of the right count always carries the CRC of its user bits, so
with a working block the check passes whatever data the peers hold, and a
stripe whose members hold data of other stripes returns wrong data as OK.
The write counts and the lost-member rule are the guard against such a
descriptor.

The counters and interrupt bits of a rebuild that ends uncorrectable are
updated no later than the cycle its completion is presented. A read of
``REBUILD_DONE_COUNT`` whose access phase comes two or more cycles after a
rebuilt completion is taken sees it. A cancel or timeout during a rebuild is
not counted as a failed rebuild. ``REBUILD_START_COUNT`` counts the slot
taken, whatever the rebuild's end.

Neither a peer read nor a rebuilt request writes the offset history (see
*Offset history*).

A rebuild of M members sends at least M - 1 reads. At Z = 512 each peer
takes 288 flash input beats, which is the serial stage. A stripe of 16 members
at a read time T of 2,000 cycles takes about 2 T + 15 x 288 cycles, with one
accumulate transfer of 256 cycles per peer on the output side and the
rebuilt word after the last one. The peer transfers share the output port
with host data, one K/128-cycle transfer per peer. The latency and
throughput targets are those of traffic without rebuilds.

Rebuild outcomes where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rebuild slot is in use from the cycle a request takes it until it is
released. ``REBUILD_STATUS`` shows the slots in use. A slot is released when
the rebuilt word has been taken into the output path, when a failed rebuild
has ended, or when its request is cancelled or times out. A peer word that
the block has begun to move into the slot, or a rebuilt word that it has
begun to move into the output path (64 columns, at most one a cycle), is
always moved in full first. A release can therefore follow the kill by up to
max(K/128, 64) + 8 cycles, which is 72 at Z = 64 and 264 at Z = 512.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write to ``STRIPE_MEMBERS`` d or a ``STRIPE_MEMBER`` word of d while a
       slot in use holds descriptor d
     - PSLVERR. The write is ignored and the write count does not move.
   * - Write to ``REBUILD_PAGE_BITS`` while any slot is in use
     - PSLVERR. The write is ignored and no write count moves.
   * - Write to descriptor d, or to ``REBUILD_PAGE_BITS``, after a request
       naming d was accepted and before it takes a slot
     - The write is accepted. The request's rebuild, if it comes to one, ends
       in a stripe mismatch at entry.
   * - Descriptor write in the cycle a read command naming it is accepted
     - The order is free. The request either uses the descriptor as written
       or ends its rebuild in a stripe mismatch at entry.
   * - Descriptor write accepted in the cycle a request takes a slot with
       that descriptor
     - Stripe mismatch at entry.
   * - Two rebuilds in progress and a third request reaching tier 5
     - The third waits for a slot and can time out while waiting. Its tier is
       4 or lower until its first peer read is sent.
   * - Cancel or timeout during a rebuild
     - Completion cancelled or timeout with no data, ``tier`` 5 once a peer
       read has been sent. Outstanding peer reads are dropped on arrival and
       the slot is released.
   * - Cancel or timeout while a peer word is being moved into the slot, or
       the rebuilt word into the output path
     - As above. The move finishes and the slot is released after it.
   * - Cancel or timeout in the cycles around the end of a failed rebuild
     - The first of the two to reach the context decides the completion.
       Either the completion is cancelled or timeout and
       ``REBUILD_FAIL_COUNT`` does not move, or it is uncorrectable at tier 6
       and the count moves by one.
   * - New read command on the tag of a cancelled, timed-out or failed
       rebuild
     - Accepted once the tag is idle. Its first read is sent after the slot
       of the previous request has been released and every buffer and job of
       that request has been freed, as in *Meeting requests*.
   * - Peer burst or peer word of a request that has ended
     - Dropped. It never reaches the slot's next owner.
   * - Reset during a rebuild
     - The request ends with no completion, as every request does. Slots,
       member counts, write counts and ``REBUILD_PAGE_BITS`` are cleared, so
       every descriptor must be written again.
   * - Rebuild and host data on the output port
     - A peer word is moved into its slot only while no host data word has
       asked for or been given its output grant, so a granted request still
       streams within the guard G of *Cycle budget*.


Write path
----------

The write path encodes host data into codewords of the same code and sends
them toward the channel sequencer for programming. It works beside the read
path and shares no port, queue or counter with it. Each write packet on the
write data port becomes one program packet on the program data port and one
write completion, in the order the write packets arrive. A page written
through the write path and read back through the read path returns the user
data that was written.

Write packet
~~~~~~~~~~~~

A write packet is a header beat followed by K/128 data beats (256 at
Z = 512, 32 at Z = 64), with ``wr_tlast`` on the last data beat. Bit i of
data beat b is information bit 128 b + i, the layout of ``out_tdata``. The
last 32 bits of data beat K/128 - 1 are ignored, because the CRC-32 is placed
there. The header beat uses the field positions of the read command.
Reserved bits are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 12:8
     - ``tag``
     - Write tag, returned in the write completion.
   * - 20:16
     - ``die``
     - Die.
   * - 26:24
     - ``page_type``
     - Page type, passed to the program header unchanged. The block does not
       check it.
   * - 55:32
     - ``page_addr``
     - Page address within the die.
   * - 65:64
     - ``cw_index``
     - Codeword within the page.

The tag is not checked against other writes or against reads. Several writes
may carry one tag.

Codeword
~~~~~~~~

The information word holds the K - 32 user bits of the data beats followed by
their CRC-32, as the *Decoding specification* places it. The whole word is
scrambled with the seed of the header's die, page address and codeword index,
and the scrambled word is the content of columns 0 to 63. Parity columns 64
to 71 follow from the encoding rule of the *Decoding specification*, so every
codeword sent has a zero syndrome.

Program packet
~~~~~~~~~~~~~~

A program packet is a header beat followed by the N/128 codeword beats (288
at Z = 512, 36 at Z = 64). Bit i of codeword beat b is codeword bit
128 b + i, the layout of a flash burst. ``prog_tlast`` is set on the last
codeword beat only. The header beat has the fields of the write header at the
same positions and zero in every other bit.

.. list-table::
   :header-rows: 1

   * - ``prog_tuser`` bit
     - Name
     - Set on
   * - 0
     - start
     - The header beat, and no other beat.
   * - 1
     - abort
     - The last beat of a packet with a length error, and no other beat.

Codeword beats leave before the write packet's last beat has arrived, so the
abort flag, and not a held packet, is what keeps a bad codeword out of the
flash. The channel sequencer must program a program packet only when it
begins with the start flag, has exactly 1 + N/128 beats with ``prog_tlast``
on the last one, and its last beat has no abort flag. It must drop a packet
that is cut short by a new start flag, that has ``prog_tlast`` on any other
beat, or that ends with the abort flag. A beat with the start flag always
begins a new packet.

Length errors
~~~~~~~~~~~~~

A write packet is short when ``wr_tlast`` comes on its header beat or on a
data beat before beat K/128 - 1. The data beats it lacks are taken as zero,
so every user bit that did not arrive is 0. A write packet is long when its
data beat K/128 - 1 has no ``wr_tlast``. Its codeword is formed from its
first K/128 data beats, and the beats after them are consumed and dropped up
to and including the next ``wr_tlast``.

In both cases the program packet still leaves whole, with the abort flag on
its last beat, and the write completion reports a length error.
``WRITE_LENGTH_COUNT`` is incremented and interrupt event 7 is raised after
the program packet's last beat is taken, within the delay that *Registers*
gives.

Write completion
~~~~~~~~~~~~~~~~

Every write packet gets exactly one write completion, in the order of the
write packets. A completion is queued in the cycle the last beat of its
program packet is taken, and presented on the write completion port from the
next cycle, or from the cycle after the completion ahead of it is taken.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 4:0
     - ``tag``
     - Write tag of the header.
   * - 9:8
     - ``status``
     - 0 sent, 1 length error.
   * - 15:10
     - reserved
     - Zero.

Status sent means that the program packet left whole without the abort flag.
It does not mean that the page has been programmed. A header beat is taken
only while fewer than four write packets have had their header beat taken and
their completion not yet taken, so a write completion port held low stalls
the write data port after four packets and loses no completion.
``WRITE_SENT_COUNT`` counts the program packets whose last beat is taken
without the abort flag.

Flow control
~~~~~~~~~~~~

``prog_tready`` low stalls the write data port and loses nothing. The
write path takes no data beat of the next packet before the last codeword
beat of the current one has been taken on the program data port. The header
beat of the next packet can be taken earlier.

At Z = 512 the write path takes one data beat a cycle and sends one beat a
cycle. Between the last data beat and the first parity beat it spends about
ten cycles on the last row sums and the parity solve, so back-to-back packets
take about 298 cycles each on the program data port with ``prog_tready``
high. At Z = 64 a data beat holds two columns and up to eight blocks of the
base matrix, and the write path takes at most one data beat in eight cycles,
below the port's line rate.

Ordering against reads
~~~~~~~~~~~~~~~~~~~~~~

The block does not order writes against reads. A read command for a page
whose program packet has not yet left, or has left but has not been
programmed, may return the old content, an erased page or the new data,
depending on the channel sequencer. A read of a written page is valid only
after its write completion with status sent and the channel sequencer's own
program-done, which firmware waits for.

Reset of the write path
~~~~~~~~~~~~~~~~~~~~~~~

While ``rst_n`` is low, ``wr_tready`` is low and ``prog_tvalid`` and
``wcpl_tvalid`` are low. A reset ends the packet in flight. Its write packet
is neither finished nor completed, and a program packet that was partly sent
is never finished, so the channel sequencer drops it at the next start flag
or at its own reset. Completions waiting in the queue are lost, so firmware
must treat every write without a completion as not written. The first beat
taken on the write data port after reset is a header beat.

Registers
---------

The registers are 32 bits wide. APB writes take effect in the access phase.
``pready`` may be held low for wait states. Unlisted bits read as zero and
ignore writes. Registers marked *idle* accept writes only while
``STATUS.IDLE`` is 1. Configuration is therefore constant for the life of
every request.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x54564E01
     - Block identifier and version.
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - Bit 0 bit-flipping decoder built, bit 1 tracker built, bit 2
       statistics built. Bits 31:16 hold Z.
   * - 0x008
     - ``STATUS``
     - RO
     - 0x1
     - Bit 0 is ``IDLE``, set when no tag is busy, no read ID is allocated
       and no work of a finished request is left in the block. It rises one
       cycle after the last of these ends. Bits 13:8 hold the number of busy
       tags. A decode of a cancelled or timed-out request is dropped at its
       next iteration boundary, so ``IDLE`` can return up to 512 cycles after
       the last completion has been taken and the last burst has ended. Peer
       decodes of a failed rebuild that are already queued run to their end.
       Up to five peer codewords can wait for or be in a hard decode, each
       taking at most
       314 I + K/128 + 1,000 cycles with I the hard iteration limit in use,
       so ``IDLE`` can return up to 5 (314 I + K/128 + 1,000) cycles after
       that point (30,280 at Z = 64 with the reset value of
       ``ITER_LIMITS``).
   * - 0x00C
     - ``WRITE_STATUS``
     - RO
     - 0x1
     - Bit 0 is ``WRITE_IDLE``, set when every write packet whose header beat
       has been taken has had its completion taken. It is cleared in the
       cycle after a header beat is taken and set in the cycle after the last
       completion is taken. The excess beats of a long packet that arrive
       after its completion has been taken do not clear it. Bits 10:8 hold
       the number of write completions waiting on the write completion port,
       the one presented included.
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bits 9:0, one bit per interrupt event, set by the event.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 9:0. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is
       nonzero.
   * - 0x020
     - ``ERASED_THRESHOLD``
     - RW idle
     - 0x100
     - Bits 15:0. A page with at most this many zero bits is erased.
   * - 0x024
     - ``MS_CONFIG``
     - RW idle
     - 0x3
     - Bits 1:0, min-sum offset.
   * - 0x028
     - ``ITER_LIMITS``
     - RW idle
     - 0x141410
     - Iteration limits of hard (5:0), 2-bit soft (13:8) and 3-bit soft
       (21:16) decodes. The limit used is the value clamped to 1 to 20.
   * - 0x02C
     - ``RETRY_ENTRIES``
     - RW idle
     - 0x4444444
     - Retry-table entries of page type p in bits 4p+3:4p. Values above 8
       are used as 8.
   * - 0x030
     - ``SOFT_STEPS``
     - RW idle
     - 0x404
     - Offset step of 2-bit soft reads (3:0) and of 3-bit soft reads
       (11:8), in DAC steps.
   * - 0x034
     - ``SWEEP_CONFIG``
     - RW idle
     - 0x200409
     - Valley search: ``SWEEP_STEPS`` (3:0, used clamped to 2 to 15),
       ``SWEEP_STEP`` (11:8, DAC steps) and ``SWEEP_MARGIN`` (31:16, cells).
   * - 0x038
     - ``BF_CONFIG``
     - RW idle
     - 0x8
     - Bit-flipping pass cap (3:0), used clamped to 1 to 8.
   * - 0x040
     - ``BUSY_TAG_COUNT``
     - RO, write clears
     - 0
     - Read commands dropped on a busy tag.
   * - 0x044
     - ``BAD_OPCODE_COUNT``
     - RO, write clears
     - 0
     - Commands dropped for opcode or page type.
   * - 0x048
     - ``IDLE_CANCEL_COUNT``
     - RO, write clears
     - 0
     - Cancels dropped on an idle tag.
   * - 0x04C
     - ``UNKNOWN_ID_COUNT``
     - RO, write clears
     - 0
     - Bursts with an unknown or free read ID.
   * - 0x050
     - ``BAD_LENGTH_COUNT``
     - RO, write clears
     - 0
     - Bursts of the wrong length.
   * - 0x054
     - ``READ_FAULT_COUNT``
     - RO, write clears
     - 0
     - Bursts with a read fault.
   * - 0x058
     - ``MISCORRECTION_COUNT``
     - RO, write clears
     - 0
     - CRC failures after a zero syndrome or a decoder success.
   * - 0x05C
     - ``TIMEOUT_COUNT``
     - RO, write clears
     - 0
     - Timeout completions.
   * - 0x060
     - ``WRITE_SENT_COUNT``
     - RO, write clears
     - 0
     - Program packets sent without the abort flag.
   * - 0x064
     - ``WRITE_LENGTH_COUNT``
     - RO, write clears
     - 0
     - Write packets with a length error.
   * - 0x068
     - ``REBUILD_CONFIG``
     - RW idle
     - 0x400
     - Bit 0 is ``ENABLE``, which lets a request with ``stripe_enable`` enter
       tier 5. Bits 11:8 are ``PEER_RETRIES``, the retries of each peer,
       used clamped to 8.
   * - 0x06C
     - ``REBUILD_PAGE_BITS``
     - RW
     - 0
     - Bits 4:0, the low page-address bits that select the page within a
       block, used clamped to 24. A write while a rebuild slot is in use
       gets PSLVERR.
   * - 0x070
     - ``REBUILD_STATUS``
     - RO
     - 0
     - Bits 1:0, one bit per rebuild slot in use.
   * - 0x074
     - ``REBUILD_START_COUNT``
     - RO, write clears
     - 0
     - Rebuild slots taken.
   * - 0x078
     - ``REBUILD_DONE_COUNT``
     - RO, write clears
     - 0
     - Completions of status OK and ``tier`` 5, counted when taken.
   * - 0x07C
     - ``REBUILD_FAIL_COUNT``
     - RO, write clears
     - 0
     - Rebuilds that ended uncorrectable.
   * - 0x080
     - ``STRIPE_MISMATCH_COUNT``
     - RO, write clears
     - 0
     - Stripe mismatches.
   * - 0x084
     - ``REBUILD_CRC_COUNT``
     - RO, write clears
     - 0
     - Rebuilt words that failed their CRC.
   * - 0x0C0 + 4 d
     - ``STRIPE_MEMBERS``
     - RW
     - 0
     - Descriptor d = 0 to 15. Bits 5:0 hold the member count, stored as
       written even outside 2 to 32, bits 31:8 the write count (read only). A write while a slot in use holds
       descriptor d gets PSLVERR.
   * - 0x200 to 0x2DC
     - ``RETRY_TABLE``
     - RW idle
     - see below
     - Word 8 p + e holds entry e of page type p. Byte i is the signed
       offset of page level i.
   * - 0x400 to 0x69C
     - ``LLR_TABLE``
     - RW idle
     - see below
     - Word 24 p + 3 w + d holds the table of page type p, wordline group w
       and depth d (0 hard, 1 2-bit soft, 2 3-bit soft). Nibble i is the
       LLR for input value i.
   * - 0x800 to 0x9FC
     - ``STATS``
     - RO, write clears
     - 0
     - Statistics counters, see below. Zero without the statistics
       counters.
   * - 0x1000 + 0x80 d + 4 m
     - ``STRIPE_MEMBER``
     - RW
     - none
     - Member m = 0 to 31 of descriptor d = 0 to 15. Bits 23:0 hold the
       block address and bits 28:24 the die. A write while a slot in use
       holds descriptor d gets PSLVERR.

A read of ``RETRY_TABLE``, ``LLR_TABLE``, ``STATS`` or ``STRIPE_MEMBER`` holds ``pready`` low
for two cycles. Every other access completes without wait states.

The counters at 0x040 to 0x064 and 0x074 to 0x084 are 32 bits and wrap. A write that clears one
of them in the cycle of a new event leaves the counter at 1. Interrupt events
0 to 5 are those of the table of meeting requests, event 6 is a timeout
completion, event 7 a write length error, event 8 a stripe mismatch and
event 9 a rebuilt word that failed its CRC (*Parity rebuild*). A read whose access phase
comes two or more cycles after the cycle in which a program packet's last
beat is taken sees that packet in ``WRITE_SENT_COUNT`` or
``WRITE_LENGTH_COUNT``, and ``irq`` reflects its event 7 from that cycle. A
clear of a write counter in the cycle of that last beat or in either of the
next two cycles leaves the counter at 0 or 1. A write to an RO register is
ignored and raises no PSLVERR.

An unknown read ID, a wrong length or a read fault of a burst is counted,
and sets its interrupt bit, after the burst's first beat is taken and no
later than 64 cycles after its last beat is taken. The last beat is the one
that carries ``fdata_tlast``.

The reset value of retry-table entry e is the offset -4, 4, -8, 8, -12, 12,
-16, 16 for e = 0 to 7 in every byte. The reset LLR tables are the same for
every page type and wordline group: 0x000000C4 for hard input (bit 0 gives
+4, bit 1 gives -4), 0x0000AE26 for 2-bit counts and 0xADEF1236 for 3-bit
counts.

Statistics counters are 32 bits and saturate at 0xFFFFFFFF. A write of any
value clears a counter (see *Meeting requests* for a clear that meets an
event). Words of the window not listed read zero and ignore writes. Without
the statistics counters every word reads zero, with the same two wait states
on reads, and no access raises PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
   * - 0x800 + 4 t
     - Completions with ``tier`` t, t = 0 to 6.
   * - 0x820 + 4 s
     - Completions with ``status`` s, s = 0 to 4.
   * - 0x840 + 4 p
     - Bit-flipping decodes that ended after p passes, p = 0 to 8.
   * - 0x880 + 4 i
     - Min-sum decode results after i iterations, i = 0 to 20, hard and
       soft.
   * - 0x900 + 4 d
     - Completions of die d, d = 0 to 31.

A completion is counted when its beat is taken. A decode is counted when it
ends with a result, and a decode dropped by a cancel or timeout is not
counted.

The register header ``include/tvn_regs.h`` gives these offsets and fields
for software.
