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
the override path short. On an override s2 loads the PC register, squashes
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
