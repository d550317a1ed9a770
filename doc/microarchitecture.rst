Microarchitecture
=================

Desert-BPU runs ahead of instruction fetch. Every cycle it predicts one
fetch block, reserves a fetch target queue (FTQ) entry for it, and hands
the queue's blocks to the fetch unit. A fast micro-BTB guesses each block
in the cycle it starts, and the main predictors confirm or override the
guess two cycles later. Every speculative structure is checkpointed per
queue entry, so a redirect from execute restores it exactly. The tables
learn only when the reorder buffer commits a block.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - File
     - Contents
   * - Top level
     - ``dbp_top.sv``
     - Reset synchronizer, unit wiring, event collection for the counters,
       observation points
   * - Sweep
     - ``dbp_sweep.sv``
     - Row counter of the initialization sweep and of every table flush
   * - Registers
     - ``dbp_regs.sv``
     - APB register port, enables, table flush pulse, status, error
       capture and the event counters
   * - Prediction pipeline
     - ``dbp_pred.sv``
     - PC register, next-PC mux, stage valids and squash, final block
       select and the override compare
   * - Micro-BTB
     - ``dbp_ubtb.sv``
     - 32 entries on start PC, searched in s0, trained from s3
   * - Main BTB
     - ``dbp_btb.sv``
     - 512 sets of 4 ways on four memories, slot ranking in s1, training
       with valid and pseudo-LRU flops and the allocation buffer
   * - Bimodal base
     - ``dbp_bim.sv``
     - 8,192 two-bit counters in one memory
   * - TAGE
     - ``dbp_tage.sv``, ``dbp_tage_train.sv``
     - Six tagged tables, provider and alternate select in s1, useful
       counters and allocation in the update pipeline
   * - History manager
     - ``dbp_hist.sv``, ``dbp_hist_fold.sv``, ``dbp_hist_window.sv``
     - 1,024-bit circular history, 33 folded registers, 16-bit path
       history, windowed reads of outgoing bits, history checkpoint memory
   * - Loop predictor
     - ``dbp_loop.sv``, ``dbp_loop_train.sv``
     - 32 entries, speculative counts with their checkpoint memory, commit
       training
   * - Return address stack
     - ``dbp_ras.sv``
     - 16-entry committed stack, one speculative slot per queue entry,
       per-entry snapshots
   * - Fetch target queue
     - ``dbp_ftq.sv``
     - Pointers, fetch fields, redirect and commit checks, flush, training
       meta memory, trainable flags and the front of the update pipeline
   * - Memory wrapper
     - ``common/dbp_ram_1r1w.sv``
     - 1R1W with a bit mask, flops up to 4,096 bits, register file macros
       above

Prediction pipeline
-------------------

The PC register holds the start of the block in s0. The micro-BTB compares
it with its 32 entries, and the next-PC mux loads either the hit entry's
next PC or the start of the next chunk, so a taken micro-BTB hit costs no
bubble. The same register addresses the BTB, bimodal and TAGE memories,
whose index hashes are XOR trees of the PC and the folded histories. The
history manager shifts in the guessed block's history bits and path step
in the same cycle and hands its state before the shift (the snapshot) to
the block.

In s1 the memories return data. The BTB ranks its hits by offset into
slot 0 and slot 1, TAGE compares tags per table and slot and picks the
provider and the alternate, the loop predictor searches its tags for each
conditional slot, and the return stack offers its top. The guess is
written into the queue and can leave as a fetch request in the same
cycle.

s2 builds the block for each of the four ways it can end (slot 0 taken,
slot 1 taken, cut after slot 1, end of chunk) from registered data and
compares each with the guess before the directions are known. The
directions only select one of four precomputed mismatch flags, which keeps
the override path short. A taken end carries its slot's kind and RVC flag,
which the micro-BTB learns with the rest of the block and the queue keeps
with the fetch fields, so each compare takes four bits more. On an override s2 loads the PC register, squashes
s0 and s1, restores the history from the block's snapshot with the final
bits, and the queue rolls back and flushes fetch. The loop counts and the
return stack take the final block in s2.

In s3 the block's training meta is written into the queue's meta memory,
its history snapshot and slot layout into the history checkpoint memory,
its loop counts into the loop checkpoint memory, and the micro-BTB learns
the final block.

Enables and memory reads
------------------------

A block samples the four enables of ``CTRL`` in the cycle it fires s0 and
carries them in its stage registers and its training meta. Each disabled
part is removed at one point of the pipeline:

.. list-table::
   :header-rows: 1

   * - Part
     - Prediction
     - Training
   * - Micro-BTB
     - The s0 hit is ignored, so the guess is the fall-through
     - The s3 write is dropped
   * - TAGE
     - The TAGE memories are not read in s0, and s2 takes the bimodal
       direction registered from s1 and a zero TAGE meta
     - The zero meta names T0 as provider, and the TAGE unit trains
       nothing for the commit
   * - Loop predictor
     - The s1 lookup is not started, and s2 neither uses nor updates the
       loop counts
     - The loop unit trains nothing for the commit
   * - Return stack
     - The s1 top is ignored, and the s2 operation is none
     - The committed stack is left alone for the commit

The BTB and bimodal memories are read in every cycle in which s0 holds a
block, the queue has room and no sweep runs, and the TAGE memories only
when TAGE is also enabled. These read enables come from flops. The restart
and the s2 override of the cycle would add the redirect check and the
override compare to the memory enable pins, so they squash the block
after its read instead, and the data of a squashed read is never used.

Table flush
-----------

A write of ``CMD.FLUSH`` reaches the sweep and the queue as a one-cycle
pulse from the register unit. The sweep ignores a pulse while it is busy,
and otherwise walks every row again as after reset, with each table
clearing its flop state under the busy flag. Only the sweep after reset
holds the redirect and commit ports low, so backend traffic continues
during a flush and a redirect waits in s0 for the sweep to end. The queue
keeps one trainable flag per entry. s0 sets the flag of the entry it
reserves, and the flush pulse clears every flag, the clear winning in the
cycle of both. The flag, read when the commit is taken and masked by a
pulse in u0 or u1, drives ``update_t.train``, so a commit whose u2 falls
in or after the first sweep cycle trains nothing. The committed return
stack ignores the flag and follows every commit of a block with the stack
enabled.

Redirect path
-------------

The queue checks a redirect's index against its pointers and hands the
target to the next-PC mux in the same cycle, so the corrected block is in
s0 one cycle later and its fetch request leaves two cycles after the
redirect. The history manager reads the checkpoint in the redirect cycle
and, in the next cycle, shifts the snapshot by the entry's actual bits and
path step and bypasses the result into the TAGE and ITP hashes (see
`History manager`_). The loop predictor restores all 32 counts in
the cycle after the redirect, and the return stack restores its top and
count from per-entry flops. The queue rewrites the redirected entry one
cycle late, off the restart path, and forwards the pending end offset to a
commit of that entry.

History manager
---------------

The history manager holds the 1,024-bit global history as a circular
buffer with a head pointer, 33 folded registers and the 16-bit path
history. Each of the six TAGE tables and five ITP tables has three folded
registers: one of its index width (9 bits for TAGE, 8 for the ITP) and
two of its tag width and one less. The ITP registers are updated in
parallel with TAGE's by the same logic, so they add no depth to the s0
loop or the redirect path. The ITP registers and the path history shift
whether or not the ITP is enabled, and a table flush leaves them alone.

A shift rotates each folded register and XORs in the new bit and the bit
that leaves the table's history length. To keep the 1,024-to-1 select off
the s0 loop, each table reads its next outgoing bits a cycle early from
the registered head pointer, through a window of two adjacent 8-bit rows
of the history. T1 of either predictor (length 4) is held bit for bit and
needs no window. The history itself is written one cycle after the shift.
The path step of a block is the XOR of eight bits of the micro-BTB's next
PC into two, followed by the shift select, beside the PC register's load.

Four sources update the state, in priority order:

.. list-table::
   :header-rows: 1

   * - Source
     - Next state
   * - Redirect, cycle after it
     - The checkpoint, shifted by the entry's actual bits and path step,
       then by the corrected block's s0 bits and step
   * - s2 override
     - The s2 block's snapshot, shifted by the final bits and step
   * - s0 fire
     - The state, shifted by the guessed bits and step
   * - No source
     - Unchanged, also in the redirect cycle itself

In the redirect cycle the queue's index addresses the checkpoint memory.
In the next cycle the restore combines the read data with the queue's
registered copy of the redirect (offset, kind, direction, voided flag and
target). The loop predictor takes the same copy, and neither unit
registers the redirect itself.

Each checkpoint stores six outgoing bits per table. The restore cycle
shifts up to two bits of the redirected block and two of the corrected
block, and loads the outgoing register with the two bits that the next
block can shift a cycle later. A window reads its bits a cycle ahead from
the registered head, and the restored head is not registered before the
next block's cycle, which leaves all six bits to the checkpoint. The late
history write does not add to the count, because every window starts at
least four bits behind its head. The outgoing bits are read from the
history at the s3 block's own head in the cycle of the write, so the
snapshot that travels with a block carries none. The checkpoint entry
drops the pad bits of the shorter tags:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
   * - Head pointer
     - 10
   * - TAGE folded registers
     - 174
   * - TAGE outgoing bits
     - 36
   * - ITP folded registers
     - 145
   * - ITP outgoing bits
     - 30
   * - Path history
     - 16
   * - Slot layout (valid flags, offsets, conditional flags)
     - 12
   * - Total
     - 423

Update pipeline
---------------

A commit is checked and taken in u0, when the queue reads the entry's
training meta. In u1 each table reads the flop-held rows it needs: BTB
valid bits and pseudo-LRU, useful counters, loop entries. In u2 each table
decides its updates and writes its flops, forwarding to the next commit so
that every commit sees all earlier ones. In u3 the memories are written.
One commit is taken per cycle.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Rows x bits
     - Implementation
   * - BTB ways (4)
     - 512 x 63
     - 8 register file macros of 64 x 64 each
   * - Bimodal
     - 512 x 32
     - 8 macros of 64 x 64
   * - TAGE tables (6)
     - 512 x 22 to 32
     - 8 macros of 64 x 64 each
   * - FTQ training meta
     - 64 x meta width
     - macros of 64 x 64
   * - History checkpoints
     - 64 x 423
     - 7 macros of 64 x 64
   * - Loop checkpoints
     - 64 x 340
     - 6 macros of 64 x 64

The wrapper keeps arrays of up to 4,096 bits in flops and maps larger ones
to the ASAP7 ``fakeregfile_64x64`` macros, which have one read and one write
port and a bit write mask. A read and a write of one row in the same cycle
return the old row. The project's own simulation models of the macros are
in ``dv/macros``.

Instruction prefetch
--------------------

Two units sit beside the FTQ. ``dbp_pf`` (the prefetch scan) walks the final
entries that fetch has not yet requested and probes their lines, and
``dbp_mq`` (the miss queue) turns missing lines and the instruction cache's
demand misses into L2 requests and passes the fills on to the cache. Both
are built from flops only and add no memory.

.. list-table::
   :header-rows: 1

   * - Unit
     - File
     - Contents
   * - Prefetch scan
     - ``dbp_pf.sv``
     - Prefetch pointer and clamps, scan register, recent-line filter,
       probe pipeline, probe response decode
   * - Miss queue
     - ``dbp_mq.sv``
     - 16 entries with their age matrix, compare and write stages, budget,
       L2 request register, skid buffer, refill and invalidation control

Scan pipeline
~~~~~~~~~~~~~

The FTQ hands the scan its fetch pointer and the final pointer
(``ftq_scan_ptrs_t``), both from flops. The final pointer is the BPU pointer
less the blocks in s1 and s2, so the scan never sees a block that an override
can still change. The scan clamps its pointer with two 7-bit subtractions from
the fetch pointer and sends the clamped value as the read index
(``pf_ftq_rd_idx_o``).

The read port is one more 64-to-1 mux on the FTQ's fetch-field flops. It
selects the start PC, end offset, taken bit and ``end_wide`` bit (44 bits) of
the indexed entry into a register, which loads only when the scan loads an
entry (``pf_ftq_scan_load_o``). ``ftq_pf_rd_entry_i`` therefore holds the
entry that the scan loaded last, and the scan reads it only in the cycle
after that load. The mux taps the flops' outputs
and adds only load to them. ``end_wide`` is a new fetch-field bit. s2 writes
it with the final block (taken, and the taken slot's BTB ``rvc`` bit clear),
a redirect writes it from its own ``taken`` and ``rvc``, and s1 writes 0. It
is selected by the same direction select that picks the end offset, which
adds one bit to the queue write and nothing to the override compare or the
PC register load.

The scan register holds one entry and a done bit per line. Line B is line A
plus one, a 33-bit incrementer, which is a prefix of AND gates and far
shorter than an adder. The current line is compared with the 8 lines of the
filter, a ring of 33-bit flops, and the probe valid is formed from that
result, the scan register's valid, ``PF_EN`` and the queue's room term. Every
input of that path is a flop.

A two-stage shift register follows each probe taken, with its FTQ index. Its
first stage gives ``pf_mq_inflight`` and its second ``pf_mq_due``, so the
queue's budget reads flops only. In the cycle a response arrives, the scan
decodes the outcome and passes a missing line straight to the queue's compare
stage with the index from the second stage.

Compare and write stages
~~~~~~~~~~~~~~~~~~~~~~~~

A new line is compared in one cycle and written in the next. The compare
stage takes the line from ``ic_bpu_miss_i`` or from the probe response,
compares it with the 16 entry lines and the write stage's line (17 equality
compares of 50 bits), masks the matches with the per-entry flags that decide
a drop or a merge, and registers the decision: open or merge, the target
entry, the line, the demand flag and the FTQ index. The lowest free entry
other than the write stage's own is found from the entries' state flops in
parallel with the compares, so it adds no depth to the input path. The write
stage writes the entry from that register in the next cycle. Neither the
entry flops nor the issue select sees a compare result in the cycle it is
formed.

Because the write stage's line is compared too, two lines that arrive back to
back never open two entries. The write stage's merge also holds the skid
buffer's head when the head belongs to the merged entry, so that the demand
flag is set before the line's last beat can leave.

Entries and issue
~~~~~~~~~~~~~~~~~

Each entry holds a 3-bit state (``FREE``, ``WAIT``, ``ISSUED``, ``FILL1``,
``FILLED``, ``RETIRING``), the 50-bit line, the 6-bit FTQ index, the demand,
prefetch, stale and error flags, a 1-bit retiring count and a row of the age
matrix. Row *i* has bit *j* set when entry *j* was opened after entry *i*.
When the write stage opens an entry, it clears that entry's row and sets the
entry's column in every other row, without reading the state flops. For any
two entries opened since reset exactly one of the two bits between them is
set. The rows need no update on merges, frees or a reissue, and a reissued
entry keeps its age.

An entry's flops load only in a cycle in which the write stage opens it or
merges into it, a beat is accepted for it, an invalidation marks it stale, its
last beat leaves the skid buffer, or it is ``RETIRING``. A ``WAIT`` entry also
loads whenever a redirect or an invalidation would free it or the request
register is free, so that the enable does not wait for the demand match or
the age select.

The request register loads when it is empty or its request is taken. The
eligible set is every ``WAIT`` entry not freed in the cycle, narrowed to those
with the demand flag when there are any. The oldest eligible entry is the one
whose column has no eligible bit set, an AND over 15 terms per entry. Its line
and number pass through a one-hot 16-to-1 mux into the register.

Two inputs of the cycle reach the select through the frees. An invalidation
taken in the cycle removes the prefetch entries from the eligible set at one
gate. A demand miss taken in the cycle keeps the entry that its line matches,
so the miss valid and the compare stage's match reach the eligible set too.
The compare stage selects its line with the due flag of the probe pipeline,
which is a flop, so the miss valid enters only at the final AND with the
match. The free count of the next cycle is formed as if every release and
invalidation went ahead, together with that count less one, and the match is
used only to choose between the two. At most one entry can be kept this way,
because no two ``WAIT`` entries hold one line.

The redirect release (``ftq_release_t``) is registered in the FTQ and arrives
a cycle after the redirect, so each entry's range check, a 6-bit subtraction
and a 7-bit compare, sits off the redirect path. The FTQ forms the release
from the void pointer that the redirect already computes, which adds one flop
load to that net.

Skid buffer and refill
~~~~~~~~~~~~~~~~~~~~~~

The skid buffer is a two-entry FIFO of fill beats (ID, beat number, data,
``last`` and ``error``, 263 bits each). The L2 fill ready is the inverse of
its full flag, so the buffer takes a beat in every cycle in which one leaves,
and a beat reaches the refill port in the cycle after it is taken. The refill
payload adds the head entry's line and demand flag through a 16-to-1 mux on
the head's ID. The refill valid and the invalidation ready are formed from the
head, the entry's stale flag, the write stage's merge target, a flop that
holds the invalidation valid of the previous cycle, and a flag that is set
when the cache takes a beat 0 and cleared when it takes the last beat.

Budget
~~~~~~

The demand ready and the scan's room compare one count with 1 and with 3: the
number of free entries, less the write stage's open and the probes in
flight. The count is a 16-bit population count of the free flags and a
subtraction of at most 3, all from flops. Keeping ``MqDemandReserve`` (2)
entries back from the scan means that prefetches cannot hold off the cache's
own misses, and counting the probes in flight means a probe response never
needs an entry that is not there. The flop that records a demand miss held
waiting stops new probes, so the compare stage is free for the demand miss
once the responses already due have passed.

Size and timing
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Part
     - Flops
   * - Miss queue entries (line, index, state, flags, retiring count)
     - 1,040
   * - Age matrix
     - 256
   * - Skid buffer
     - 528
   * - Compare and write stages, request register
     - 120
   * - Scan register, pointer, filter and probe pipeline
     - 340
   * - FTQ read register
     - 44
   * - Other control and event flags
     - 40
   * - Total
     - about 2,400

The prefetcher must not lengthen the three loops that set the clock (see
`Prediction pipeline`_ and `Redirect path`_), and every one of its own paths
must close at 1.739 ns at the slow corner. It touches those loops only through
flop outputs: the scan pointers, the read port's mux, ``end_wide`` and the
release are loads or registered copies, and nothing the prefetcher computes
feeds the PC register, the history or a memory address. Its longest paths
are these:

* The read port, a 64-to-1 mux of 44 bits behind the 7-bit clamp, ends in a
  register. It is about six mux levels after two short subtractions. The
  read index comes from the pointer flops and does not depend on the probe
  ready. The ready reaches the register's enable instead, through the held
  entry's done logic and the scan's load, which also enables the pointer.
* The compare stage runs from an input port through 50-bit equality (about
  six gate levels), the drop and merge masks and a 17-way select into the
  write-stage register. The lowest-free search runs beside it from flops.
  The entries themselves are written a cycle later from that register, which
  is why the compares have their own cycle.
* The probe valid runs from flops through the line select, eight 33-bit
  compares and the room term to the port, and the demand ready from the
  population count to the port. Both leave most of the cycle for the output
  delay. The incrementer is off the probe path, because line B is computed
  into a register (``second_line_q``) in the entry's first cycle, while line
  A is taken from the read register.
* The issue select runs from flops through the age-matrix AND terms and a
  16-to-1 mux of 54 bits into the request register.
