Prediction and training
=======================

This page gives the rules that decide every predicted direction and target
and every table update. A reference model built from it matches the RTL
bit for bit, given the order of table reads and writes that the
observation points report (see `Ordering of reads and writes`_).

Prediction pipeline
-------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - The PC register holds the block's start. The micro-BTB is searched
       and the next-PC mux loads the next start in the same cycle. The
       block reserves an FTQ entry. The BTB and bimodal memories are read
       at rows hashed from the start PC.
   * - s1
     - BTB tags and offsets are compared and the two slots chosen. The
       block's micro-BTB guess is written into the FTQ and can leave as a
       fetch request.
   * - s2
     - The final direction of each slot and the final next PC are chosen.
       If the final block differs from the micro-BTB's guess, s2 loads the
       next-PC register, squashes s0 and s1 (the override), and the FTQ
       rolls back and flushes fetch.
   * - s3
     - The final prediction and the training meta are written into the
       FTQ, and the micro-BTB learns the final block.

s0 fires only while at least two FTQ entries are free, or one for the
first block after a redirect, and never while the initialization sweep
runs. Nothing after s0 stalls. The next-PC mux
takes, in priority order, an accepted redirect, the s2 override, the
micro-BTB hit, and the fall-through to the next chunk.

Block prediction
----------------

A block starts at start PC *s*. Its chunk is *c* = *s*\[37:4\] (34 bits)
and its start offset is *s*\[3:0\].

Main BTB lookup
~~~~~~~~~~~~~~~

The BTB has 512 sets of 4 ways. Each way holds one branch: valid, a 16-bit
tag, its offset, kind, RVC flag and 38-bit target.

- set(*s*) = *c*\[8:0\]
- tag(*s*) = *c*\[24:9\] XOR zero-extended *c*\[33:25\]

A way *hits* when it is valid, its tag equals tag(*s*), and its offset is
at or above the start offset. Slot 0 is the hit with the lowest offset, and
among equal offsets the lowest way. Slot 1 is the hit with the lowest
offset above slot 0's, again the lowest way on a tie. The block is *cut*
when a further hit lies above slot 1's offset.

Bimodal base
~~~~~~~~~~~~

The bimodal table has 512 rows of 16 two-bit counters, one per offset.

- row(*s*) = *c*\[8:0\] XOR *c*\[17:9\]

A counter predicts taken when its upper bit is set. Counters start at 1
(weakly not taken).

Final prediction
~~~~~~~~~~~~~~~~

A slot's direction is taken for every kind but ``CfiCond``. A conditional
slot takes the direction of the bimodal counter at its offset. Then:

.. list-table::
   :header-rows: 1

   * - Case
     - End offset
     - Taken
     - Next PC
   * - Slot 0 taken
     - slot 0 offset
     - 1
     - slot 0 target
   * - Slot 1 taken, slot 0 not
     - slot 1 offset
     - 1
     - slot 1 target
   * - Neither taken, block cut
     - slot 1 offset
     - 0
     - {*c*, slot 1 offset} + (1 if slot 1 is RVC, else 2)
   * - Otherwise
     - 15
     - 0
     - {*c* + 1, 0}

Returns take the BTB target until the return address stack is built.

The block's *history bits* are one bit per conditional slot reached, in
slot order, up to and including the first taken slot: a count of 0, 1 or
2, and the directions with slot 0's in bit 0. Unused bits are zero. A
block therefore adds at most two bits.

Micro-BTB
~~~~~~~~~

The micro-BTB has 32 fully associative entries keyed by start PC, each
holding the last final prediction of that start (next PC, end offset, taken
flag, history bits). It is searched in s0. On a miss it guesses the
fall-through: end offset 15, not taken, next PC {*c* + 1, 0}, no history
bits. In s3 it learns every final block, updating the entry of that start
PC or replacing the pseudo-LRU entry. A write in s3 is seen by the s0
search of the next cycle. The micro-BTB shapes timing only. s2 overrides
whenever its guess differs from the final block in next PC, end offset,
taken flag or history bits, so no guess ever reaches training.

Training
--------

Every commit runs through the update pipeline. In u0 the commit is taken
and the entry's training meta is read. In u1 the flop-held rows are read.
In u2 every update is decided and flop-held state is written. In u3 the
memories are written. Flop-held state is forwarded, so every commit sees
all earlier ones. Memory counters are trained from the values read at
prediction.

The training meta of an entry holds its start PC, its two slots as looked
up (valid, offset, kind, RVC flag, target and way) and its bimodal row as
read. The entry's *end offset* is the final prediction's, rewritten by any
redirect of the entry (see :doc:`interface`).

Bimodal
~~~~~~~

For every offset *o* with ``cond_mask[o]`` set, the direction is taken
when ``taken_cfi`` is valid with offset *o*. The counter read at prediction
moves one step towards it, saturating at 0 and 3, and the row is written
at those offsets only. A commit with an empty mask writes nothing.

Main BTB
~~~~~~~~

The BTB keeps in flops, beside its memories, a valid bit per way, a 3-bit
tree pseudo-LRU per set, and an allocation buffer of four positions, each
empty or holding a record of a recent allocation (set, tag, offset and
way). A push shifts every position by one, puts the new record in the
first, and drops the last position whether or not it holds a record. A
dropped record leaves its position empty. With set and tag taken from the
entry's start PC, a commit does the following in order.

1. *Invalidate.* A valid slot whose offset is at or below the end offset
   is confirmed when it is a conditional slot whose ``cond_mask`` bit is
   set, or when ``taken_cfi`` is valid at its offset. An unconfirmed slot's
   way is invalidated, and buffer records of that set and way are dropped.
2. *Update a hit.* When ``taken_cfi`` is valid and a valid slot (the
   lowest) has its offset, that slot's way is rewritten with the committed kind, RVC
   flag and target if any of them differs from the slot's.
3. *Update a recent allocation.* Otherwise, when a buffer record matches
   the set, tag and offset, its way is rewritten.
4. *Allocate.* Otherwise the lowest invalid way of the set is written, or
   the pseudo-LRU victim when all four are valid. Buffer records of that
   set and way are dropped, and the new record is pushed as the newest,
   dropping the oldest of four.

Steps 2 to 4 run only when ``taken_cfi`` is valid, and touch the
pseudo-LRU with the way used, whether written or not. At most one buffer
record can match in step 3. An invalidation clears only the valid bit of
the way. A rewrite keeps the record that names it. A way is written whole:
valid, tag, offset, kind, RVC flag and target.

The pseudo-LRU victim is way ``{0, b1}`` when ``b0`` is 0 and ``{1, b2}``
when it is 1. Touching a way in ``{0, 1}`` sets ``b0`` and sets ``b1`` to
the other way of the pair. Touching a way in ``{2, 3}`` clears ``b0`` and
sets ``b2`` to the other way of the pair (``b2`` is 0 for way 2 and 1 for
way 3 as a victim).

Note that the way recorded at prediction is used even when an older commit
has replaced it in the meantime. This is the known staleness of training
with delayed update, and the model does the same.

Ordering of reads and writes
----------------------------

The testbench takes the order of table accesses from observation points
in ``dbp_top`` (the ``trace`` signal, type ``trace_t``). Only the order
comes from the design. Every compared value comes from the model.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``s0_fire``, ``s0_idx``
     - A block fired s0 and reserved the entry
   * - ``s2_override``
     - s2 overrode the micro-BTB's guess
   * - ``s3_valid``, ``s3_idx``, ``s3_final``
     - A block wrote its final prediction into the entry. Its s0 was three
       cycles earlier. Blocks squashed by an override or a redirect never
       reach s3, and a block in s3 in the cycle a redirect is taken does
       not write.
   * - ``u2_valid``, ``u2_idx``
     - A commit wrote its flop-held state (two cycles after it was taken)
   * - ``u3_valid``, ``u3_idx``
     - A commit wrote the memories (three cycles after it was taken)
   * - ``sweep_busy``
     - The initialization sweep runs
   * - ``err``
     - A redirect or a commit was dropped, one report (valid and index)
       for each port

Memories are read in s0 and written in u3. A read in cycle *r* sees every
write of cycles before *r* and none of cycle *r*. Flop-held training state
is read and written by commits only, in u1 and u2.

``s3_final`` holds the start PC, the block prediction (next PC, end
offset, taken flag, history bits), and for each slot its valid flag,
offset, kind and predicted direction. A slot that is not valid has every
field zero.
