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
first block after a redirect, and never while a sweep runs, whether the
initialization sweep or a table flush. Nothing after s0 stalls. The next-PC mux
takes, in priority order, an accepted redirect, the s2 override, the
micro-BTB hit, and the fall-through to the next chunk.

A block takes the enables of ``CTRL`` in the cycle it fires s0 and carries
them through s1, s2 and s3 into its training meta (``ftq_meta_t.en``), so
a part disabled for a block is disabled for its whole life (see
:doc:`interface`, Enables). The BTB and bimodal memories are read in every
cycle in which s0 has a block, room in the queue and no sweep, the
TAGE memories only in those cycles when TAGE is enabled, and the ITP
memories only in those cycles when the ITP is enabled. A restart or an
override in the same cycle squashes the block but not its reads. A block
with TAGE disabled records a training meta whose TAGE part is all zero,
so its provider is T0 for every slot. A block with the ITP disabled
records an all-zero ITP part.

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
slot takes the loop predictor's direction when that is confident, and
otherwise the TAGE direction (see `TAGE direction predictor`_), whose base
is the bimodal counter at the slot's offset. The target of a return or
pop-then-push slot is the top of the return address stack when the stack
holds one, and the BTB target otherwise. The block's *indirect slot* is
its first valid slot of kind ``CfiIjump`` or ``CfiIcall``. Its target is
the ITP target when the ITP gives one (see `Indirect target predictor`_),
and the BTB target otherwise. Every other slot takes its BTB target.
Then:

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

A taken block also carries the kind and RVC flag of its taken slot, which
the fetch request passes on, and a block that is not taken carries
``CfiNone`` and 0.

The block's *history bits* are one bit per conditional slot reached, in
slot order, up to and including the first taken slot: a count of 0, 1 or
2, and the directions with slot 0's in bit 0. Unused bits are zero. A
block therefore adds at most two bits.

Micro-BTB
~~~~~~~~~

The micro-BTB has 32 fully associative entries keyed by start PC, each
holding the last final prediction of that start (next PC, end offset, taken
flag, kind and RVC flag of the taken slot, history bits). It is searched in
s0. On a miss it guesses the fall-through: end offset 15, not taken, kind
``CfiNone``, RVC flag 0, next PC {*c* + 1, 0}, no history bits. In s3 it
learns every final block, updating the entry of that start PC or replacing
an entry of the design's choice, so a guess for a start that it has
learned can still be the fall-through. A write in s3 is seen
by the s0 search of the next cycle. The micro-BTB shapes timing only. s2
overrides whenever its guess differs from the final block in next PC, end
offset, taken flag, kind, RVC flag or history bits, so no guess ever
reaches training.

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

The bimodal table trains at every offset *o* with ``cond_mask[o]`` set,
except at the offset of a slot that trains TAGE (see `TAGE training`_)
and whose provider is a tagged table. Such a slot trains its provider
only, so the bimodal base learns just the branches and histories that no
tagged entry covers. At each offset that trains, the direction is taken
when ``taken_cfi`` is valid with offset *o*, the counter read at
prediction moves one step towards it, saturating at 0 and 3, and the row
is written at those offsets only. A commit that leaves no offset to train
writes nothing.

Main BTB
~~~~~~~~

Each way's valid bit is stored with the way in its memory, which the
lookup reads in s0 and training writes in u3. The BTB also keeps in flops a
copy of the valid bits, written in u2 and read only by training, a 3-bit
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

TAGE direction predictor
------------------------

The direction of a conditional slot comes from TAGE: the bimodal table is
its base T0, and six tagged tables T1 to T6 are indexed with growing
lengths of global history, as in the reference document on TAGE
("TAGE branch predictor", sections on the tagged components and on
geometric history lengths). The lengths follow L(i) = (int)(α^(i−1)·L(1)
+ 0.5) with L(1) = 4 and L(6) = 640.

.. list-table::
   :header-rows: 1

   * - Table
     - History length
     - Tag bits
   * - T1
     - 4
     - 8
   * - T2
     - 11
     - 9
   * - T3
     - 30
     - 10
   * - T4
     - 84
     - 11
   * - T5
     - 232
     - 12
   * - T6
     - 640
     - 13

Each tagged table has 512 rows. A row holds one entry for slot 0 and one
for slot 1 of the block that indexes it, and each entry is a tag and a
3-bit signed counter (−4 to 3). A counter predicts taken when it is zero
or above, and is *weak* at 0 and −1. Every entry also has a 2-bit useful
counter, held in flops. The initialization sweep writes tag 0 and counter
−1 to every entry and clears every useful counter.

Global history
~~~~~~~~~~~~~~

The global history *h* is a sequence of bits, *h*\ :sub:`0` the newest.
Each block shifts in its history bits (see `Final prediction`_), slot 0's
bit first. For a length *L* and a width *W* the folded history is

   fold(*L*, *W*) = XOR over *j* from 0 to *L* − 1 of *h*\ :sub:`j` · 2^(*j* mod *W*)

which the hardware keeps in circular registers, as in the reference
document on TAGE ("folded history"). After reset the history is all zero.
A table flush leaves the history alone.

Index and tag
~~~~~~~~~~~~~

For table *i*, with start PC *s* (38 bits), history length *L*\ :sub:`i`
and tag width *T*\ :sub:`i`:

- index\ :sub:`i` = *s*\[8:0\] XOR *s*\[17:9\] XOR fold(*L*\ :sub:`i`, 9)
- tag\ :sub:`i` = (*s*\[18 + *T*\ :sub:`i` − 1 : 18\] XOR
  fold(*L*\ :sub:`i`, *T*\ :sub:`i`) XOR (fold(*L*\ :sub:`i`,
  *T*\ :sub:`i` − 1) · 2)) mod 2^\ *T*\ :sub:`i`

The history used by a block is the history before its own bits.

Lookup
~~~~~~

The tables are read in s0 with the indices of the block. For slot *k*,
table *i* hits when the tag of its slot-*k* entry equals tag\ :sub:`i`.
The *provider* is the hitting table with the longest history, and the
*alternate* the next longest hitting table. Where no table hits the
provider is T0, and where only one hits the alternate is T0. T0 predicts
with the bimodal counter at the slot's offset.

If the provider is a tagged table with a weak counter, the entry is taken
as newly allocated, and a 4-bit alternate-use counter decides: at 8 or
above the slot takes the alternate's prediction, otherwise the
provider's. Otherwise the slot takes the provider's prediction. The
alternate-use counter starts at 8. It is read in s1, so a block sees the
value left by every commit whose u2 came before its s1 cycle.

TAGE training
~~~~~~~~~~~~~

A slot trains TAGE when it is a conditional slot confirmed by the commit
(see `Main BTB`_ step 1, with its ``cond_mask`` bit set). Its outcome is
taken when ``taken_cfi`` is valid at its offset. Slot 0 trains before
slot 1, so slot 1 sees slot 0's flop-held updates.

1. *Alternate-use counter.* When the provider is a tagged table with a
   weak counter and the provider's and the alternate's predictions differ,
   the counter counts up (saturating at 15) if the alternate was right and
   down (saturating at 0) otherwise.
2. *Provider counter.* When the provider is a tagged table, its counter
   as read at prediction moves one step towards the outcome, saturating
   at −4 and 3, and the entry is written back with its tag.
3. *Useful counter.* When the provider is a tagged table and the
   provider's and the alternate's predictions differ, the provider entry's
   useful counter counts up (saturating at 3) if the provider was right,
   and down (saturating at 0) otherwise.
4. *Allocation.* When the TAGE prediction of the slot was wrong and the
   provider is not T6, every longer table whose slot-*k* entry at its
   prediction-time index has a useful counter of zero is a candidate.
   With two or more candidates, bit 0 of the allocation LFSR picks the
   second shortest when set and the shortest otherwise, and with one the
   single candidate is taken. The chosen entry is written with
   tag\ :sub:`i` and a counter of 0 if the outcome was taken or −1 if not,
   and its useful counter stays zero. With no candidate, the useful
   counters of the slot-*k* entries of every longer table are decremented
   (saturating at 0) and the failed-allocation counter counts up. When
   that 8-bit counter reaches 255 every useful counter of every table is
   cleared and the counter returns to 0 (a useful-counter reset). The
   LFSR steps once after every allocation decision, with or without a
   candidate.

The allocation LFSR is 16 bits, Fibonacci, with taps 16, 14, 13 and 11: a
step shifts left and brings in bit 15 XOR bit 13 XOR bit 12 XOR bit 10. It
starts at 0xACE1. Useful counters, the alternate-use counter, the
failed-allocation counter and the LFSR are flop-held: read in u1, written
in u2, and forwarded, so every commit sees all earlier ones. The tables
are written in u3, with one write per table, in which each slot's entry is
written only when that slot updates it.
Allocation never overwrites an entry whose useful counter is nonzero.

The training meta of an entry adds, per table, the index and tag computed
at prediction, and per slot the provider, the alternate, the provider's
counter as read, the provider's and the alternate's predictions and the
TAGE prediction.

Indirect target predictor
-------------------------

The indirect target predictor (ITP) predicts the target of a block's
indirect slot, in the style of the ITTAGE predictor. The BTB target is its
base prediction, and five tagged tables T1 to T5 refine it with growing
lengths of global history, L(i) = (int)(α^(i−1)·L(1) + 0.5) with L(1) = 4
and L(5) = 640. Returns and pop-then-push keep the return stack.

.. list-table::
   :header-rows: 1

   * - Table
     - History length
     - Tag bits
   * - T1
     - 4
     - 9
   * - T2
     - 14
     - 10
   * - T3
     - 51
     - 11
   * - T4
     - 180
     - 12
   * - T5
     - 640
     - 13

Each table has 256 rows of one entry: a valid bit, a tag, a 38-bit target
and a 2-bit confidence (0 to 3). Every entry also has a useful bit, held in
flops. The initialization sweep writes valid 0, tag 0, target 0 and
confidence 0 to every entry and clears every useful bit. Every training
write sets the valid bit.

Path history
~~~~~~~~~~~~

The ITP also hashes a 16-bit path history *P*, because the targets of a
dispatch jump often follow the path while the conditional history barely
changes. A block whose prediction is taken shifts two bits folded from its
next PC *t* (38 bits) into *P*:

- *P* ← (*P* · 4 + *f*\ (*t*)) mod 2^16, with *f*\ (*t*) = *t*\[1:0] XOR
  *t*\[3:2] XOR *t*\[5:4] XOR *t*\[7:6]

A block that is not taken leaves *P* alone. After reset *P* is zero, and
a table flush and the ITP enable leave it alone. The path history is
speculative like the global history (see `Speculative history and
recovery`_).

Index and tag
~~~~~~~~~~~~~

Table *i* hashes the path bits that its history length covers,
*m*\ :sub:`i` = *P* AND (2^min(*L*\ :sub:`i`, 16) − 1), so T1 sees the last
two taken targets and T3 to T5 all eight. With start PC *s*, folded
histories as for TAGE (see `Global history`_) and tag width
*T*\ :sub:`i`:

- index\ :sub:`i` = *s*\[7:0\] XOR *s*\[15:8\] XOR fold(*L*\ :sub:`i`, 8)
  XOR *m*\ :sub:`i`\[7:0\] XOR *m*\ :sub:`i`\[15:8\]
- tag\ :sub:`i` = (*s*\[18 + *T*\ :sub:`i` − 1 : 18\] XOR
  fold(*L*\ :sub:`i`, *T*\ :sub:`i`) XOR (fold(*L*\ :sub:`i`,
  *T*\ :sub:`i` − 1) · 2) XOR swap(*m*\ :sub:`i`)) mod 2^\ *T*\ :sub:`i`,
  where swap(*m*) = *m*\[7:0\] · 256 + *m*\[15:8\]

The history and the path history used by a block are those before its
own bits.

ITP lookup
~~~~~~~~~~

The tables are read in s0 with the indices of the block. Table *i* hits
when its entry is valid and its tag equals tag\ :sub:`i`. An entry that
training has never written since the last sweep therefore never becomes a
provider or an alternate, whatever its tag. The *provider* is the hitting
table with the longest history and the *alternate* the next longest
hitting table. The ITP gives a target when a provider exists and either
its confidence is above 0 or an alternate exists:

- the provider's target when its confidence is above 0,
- the alternate's target when the provider's confidence is 0.

Otherwise (no hit, or a provider of confidence 0 with no alternate) the
indirect slot takes the BTB target. The lookup is made for the block, not
for a slot, and applies only to the indirect slot. The ITP reads no
flop-held state at prediction.

ITP training
~~~~~~~~~~~~

The training meta of an entry holds, per table, the index and tag
computed at prediction, and the provider (0 for none), the alternate (0
for none), the provider's confidence and target as read (zero with no
provider), and the *alternate target*: the alternate's target as read, or
with no alternate the BTB target of the block's indirect slot (zero when
the block has none). The ITP's *predicted target* is the provider's
target when the provider exists with a confidence above 0, and the
alternate target otherwise. This is the target the indirect slot took.

A commit trains the ITP when the block entered s0 with the ITP enabled,
``taken_cfi`` is valid with kind ``CfiIjump`` or ``CfiIcall``, and the
block's indirect slot as looked up has the offset of ``taken_cfi``. Let
*y* be ``taken_cfi.target``. Then, in u2:

1. *Provider entry.* With a provider, the entry is written back with its
   tag. When the provider's target equals *y* its confidence counts up
   (saturating at 3). Otherwise a confidence of 0 replaces the target
   with *y*, and a higher confidence counts down by one and keeps the
   target. The entry is written even when nothing changes.
2. *Useful bit.* With a provider whose target equals *y* while the
   alternate target does not, the provider entry's useful bit is set.
3. *Allocation.* When the predicted target differs from *y* and the
   provider is not T5, every longer table whose entry at its
   prediction-time index has a clear useful bit is a candidate. With two
   or more candidates, bit 0 of the ITP's allocation LFSR picks the
   second shortest when set and the shortest otherwise, and with one the
   single candidate is taken. The chosen entry is written with
   tag\ :sub:`i`, target *y* and confidence 0, and its useful bit stays
   clear. With no candidate, the useful bits of the entries of every
   longer table are cleared and the ITP's failed-allocation counter
   counts up. When that 8-bit counter reaches 255 every ITP useful bit is
   cleared and the counter returns to 0 (an ITP useful-bit reset). The
   LFSR steps once after every allocation decision, with or without a
   candidate. A wrong target provided by T5 neither allocates nor counts.

An indirect jump or call that was not in a slot at prediction allocates
only in the BTB. The ITP's allocation LFSR is its own: 16 bits, Fibonacci
with the taps of TAGE's (see `TAGE training`_), starting at 0x9E37. It is
kept over a table flush, as TAGE's is. The ITP never touches TAGE's LFSR
or counters, so a commit can allocate in both predictors, each with its
own LFSR. Useful bits, the failed-allocation counter and the LFSR are
flop-held: read in u1, written in u2, and forwarded, so every commit sees
all earlier ones. The tables are written in u3, at most one entry per
table, since an allocation is always in a table longer than the provider.
Allocation never overwrites an entry whose useful bit is set.

Speculative history and recovery
--------------------------------

Every block shifts its history bits and its path step at s0 from the
micro-BTB's guess. If the final block differs, the s2 override restores
the block's snapshot and shifts the final bits and the final path step,
so every block that reaches s3 was predicted with the history and path
history of the final blocks before it on its path. A redirect of
entry *X* restores *X*'s snapshot and shifts *X*'s actual bits: a zero for
each conditional slot of *X* below the redirect offset, then the
redirecting instruction's direction if it is a conditional slot of *X*
(its kind is ``CfiCond`` and a slot of *X* sits at its offset). Replays
and non-control-flow redirects add only the zeros. A voided entry adds
nothing, so the history returns to what it was before *X*. The path
history is restored from the same snapshot and shifted with the
redirect's ``target`` when its kind is not ``CfiNone`` and ``taken`` is
set, and left as restored otherwise. The ITP's folded histories are part
of the snapshot and follow the global history. Counter tables are never
rolled back, as in the reference document on gshare and
speculative global history ("repairing the history").

Loop predictor
--------------

The loop predictor learns branches that run a fixed number of iterations
between exits, and overrides TAGE for them once it is confident. It has 32
fully associative entries. Each holds a valid bit, a 16-bit tag, the loop
direction (the direction while iterating), a 10-bit trip count, a 10-bit
committed iteration count, a 10-bit speculative iteration count, a 2-bit
confidence and a 3-bit age. The tag of a branch at PC *p* (38 bits, the
branch's own address) is *p*\[15:0\] XOR *p*\[31:16\]. No two valid
entries share a tag.

Loop prediction
~~~~~~~~~~~~~~~

In s1 each valid slot of kind ``CfiCond`` searches the entries by tag. A
hit on an entry with confidence 3 is *confident*, and the slot's loop
prediction is the exit (the opposite of the loop direction) when the
entry's speculative count equals its trip count, and the loop direction
otherwise. In s2 a confident loop prediction replaces the TAGE direction
of the slot (a *loop override*).

In s2, once the block's final directions are known, the entry that each
conditional slot reached by the block hit in s1 updates its speculative
count with that slot's final direction: plus one (saturating at 1,023) for
the loop direction as the entry holds it in s2, zero for the exit. The
update applies even if a commit has replaced the entry since s1. The two
slots of a block lie at different offsets of one chunk, so their tags
differ and they never hit the same entry. A block in s1 sees the update
of the block in s2 in the same cycle.

Entries are read in s1, so a block sees every commit whose u2 came before
its s1 cycle.

Checkpoints and recovery
~~~~~~~~~~~~~~~~~~~~~~~~

Each block's snapshot is the 32 speculative counts before its own s2
update, with the index of the entry each slot hit (or none). It is written
into the loop checkpoint memory at s3. A redirect of entry *X* restores
*X*'s counts in the cycle after it is taken and applies *X*'s actual
outcomes to the entries its slots hit: for each conditional slot below the
redirect offset the outcome is not taken, and for a conditional slot at
the redirect offset it is the redirect's direction when the redirect's kind
is ``CfiCond``. Other kinds apply nothing at that offset. Each outcome
moves the count as in s2, comparing with the entry's loop direction at the
time of the restore. A voided entry applies nothing.

A commit that allocates an entry sets its speculative count to zero in
u2. When a restore or an s2 update meets such an allocation in one cycle,
the allocation wins for its entry, because it is newer. Note that a later
restore can still bring back a count taken before the allocation. This is
speculation that the next exit repairs, and the model does the same.

The initialization sweep clears every entry and every speculative count.
The checkpoint memory is not swept.

Loop training
~~~~~~~~~~~~~

A slot trains the loop predictor when it trains TAGE (a confirmed
conditional slot). Slot 0 trains before slot 1. The entry is found by tag
in u1, with forwarding, so a commit sees every earlier one.

On a hit:

- If the outcome equals the loop direction, the committed count counts up.
  At 1,023 the entry is invalidated instead (the loop is too long).
- Otherwise (an exit), the confidence counts up (saturating at 3) when the
  committed count equals the trip count. When it differs, the trip count
  takes the committed count and the confidence returns to 0. The
  committed count returns to 0.
- When the slot took the loop override and the loop prediction was wrong,
  the entry is invalidated. When it took the override, was right, and the
  TAGE prediction was wrong, the age counts up (saturating at 7).

On a miss, when the TAGE prediction of the slot was wrong, an entry is
allocated: the lowest entry that is invalid or has age 0. It gets the
branch's tag, the loop direction opposite to the outcome, trip, committed
and speculative counts of 0, confidence 0 and age 7. When every entry is
valid with a nonzero age, no entry is allocated and every age counts down
by one.

The TAGE prediction of a slot is the one in the block's training meta. For
a block with TAGE disabled it is the slot's bimodal direction (the upper
bit of the counter read at prediction), because the bimodal base stands in
for TAGE in such a block.

Return address stack
--------------------

The return address stack predicts return targets. It follows the
reference document on the combined BTB, RAS and counter-table predictor,
including its drop-oldest rule on overflow. A *call*, direct
(``CfiCall``) or indirect (``CfiIcall``), pushes the address of the
instruction after it ({*c*, offset} + 1 for a 2-byte call, + 2 for a
4-byte one). A *return* pops. A *pop-then-push* pops and then pushes.

Committed stack
~~~~~~~~~~~~~~~

The committed stack has 16 entries, a pointer that runs modulo 16 and a
count that saturates at 16. A commit whose ``taken_cfi`` is a call, return
or pop-then-push applies it in u2:

- Push: the pointer moves up by one, the entry at the new pointer takes the
  return address, and the count moves up by one unless it is 16 (the
  oldest entry is dropped).
- Pop: with a count of 0 nothing changes. Otherwise the pointer moves down
  by one and the count down by one.

Speculative stack
~~~~~~~~~~~~~~~~~

Every queue entry has one return-address slot with a link to the position
below it. A position is either a queue index, naming that entry's slot, or
a committed position, naming an entry of the committed stack. The
speculative top of stack is a position and a count from 0 to 16.

In s2 the block's final prediction applies its own operation, from its
ending slot (the taken slot, if it is a call, return or pop-then-push). A
block with the return stack disabled applies none.

- Push: the block's slot takes the return address and a link to the top,
  the top becomes the block's queue index, and the count moves up by one
  unless it is 16.
- Pop: with a count of 0 nothing changes. Otherwise the top becomes the
  link of the top's slot (for a queue index) or the committed position
  below (for a committed position), and the count moves down by one.
- Pop-then-push: the pop, then the push, whose link is the position that
  the pop reached (the top itself when the count is 0).

A return slot predicts the return address at the top of stack, read in
s1, when the count is above 0, and the BTB target otherwise. A block in
s1 sees the update of the block in s2 in the same cycle, and the committed
stack and position changes of every commit whose u2 came before its s1
cycle. A pop of a block in s2 with a count of 0 is an underflow, which
the ``ras_underflow`` event reports when the block is written in s3.

Each block's snapshot is the top and count before its own s2 update, kept
per queue entry in flops. A redirect of entry *X* restores *X*'s snapshot
in the cycle after it is taken, and applies *X*'s actual operation: the
redirecting instruction's, if it is a call, return or pop-then-push, and
none otherwise. When that operation pushes, it writes *X*'s slot in the
same cycle, with the return address after the redirecting instruction and
a link to the snapshot's top, or for a pop-then-push to the position that
its pop reaches from there. A voided entry, and an entry whose block had
the return stack disabled, applies and writes nothing.

When an entry commits with a push (a committed call or pop-then-push with
the return stack enabled), every queue-index position that names it
changes to the committed position where the push landed: the top, the
links of the slots and the snapshots. The interface requires a commit to
agree with the kind and length of its block as predicted or as last
redirected, so every entry commits with the operation that it applied last
and no position that is still read names a freed entry. A committed
position that a live position names is overwritten only by a committed
push sixteen levels deeper, so a restore is exact.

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
     - A sweep runs, the initialization sweep or a table flush
   * - ``err``
     - A redirect or a commit was dropped, one report (valid and index)
       for each port
   * - ``s3_obs``
     - With ``s3_valid``: the folded histories of TAGE and of the ITP and
       the path history that the block used, the top of
       the return stack it read in s1 (valid and address, never valid for a
       block with the return stack disabled), and which slots took the loop
       override
   * - ``events``
     - Counted events of the cycle (type ``events_t``), the inputs of the
       counters of :doc:`interface`
   * - ``ras_top``, ``ras_count``
     - Top of the speculative return stack and its count, after the
       updates of the cycle

Memories are read in s0 and written in u3. A read in cycle *r* sees every
write of cycles before *r* and none of cycle *r*. Of the flop-held state
that commits write in u2, blocks read only the alternate-use counter, the
loop entries and the return stack, in s1, so a block sees every commit
whose u2 came before its s1 cycle. The loop counts and the return stack
take each block's final prediction in s2, and a redirect taken in cycle
*t* restores them in *t* + 1. The s1 and s2 cycles of a block are two
and one cycles before its s3 record.

The fields of ``events`` that can fire for both slots of a block carry
the number of slots (0, 1 or 2), and the others are single bits.

.. list-table::
   :header-rows: 1

   * - Field
     - Cycle
     - Meaning
   * - ``block``
     - s3
     - Set with ``s3_valid``
   * - ``guess_override``
     - s2
     - Set with ``s2_override``
   * - ``redirect``
     - Redirect taken
     - One bit per ``cfi_kind_e`` value, set for the ``kind`` of a redirect
       taken and not dropped in the cycle, the start included
   * - ``commit``
     - Commit taken
     - A commit was taken and not dropped
   * - ``btb_alloc``
     - u2
     - The commit allocated a BTB way
   * - ``tage_alloc``, ``tage_alloc_fail``
     - u2
     - Slots of the commit that allocated, or found no candidate
   * - ``tage_useful_reset``
     - u2
     - The commit reset every useful counter
   * - ``loop_override``
     - s3
     - Slots of the block written in s3 that took the loop override
   * - ``loop_alloc``
     - u3
     - Slots of the commit that allocated a loop entry
   * - ``ras_underflow``
     - s3
     - The block written in s3 popped the return stack with a count of 0
       in its s2 cycle
   * - ``itp_provided``
     - s3
     - The block written in s3 ends with its indirect slot, taken to a
       target that the ITP gave from a tagged table
   * - ``itp_alloc``, ``itp_alloc_fail``
     - u2
     - The commit allocated an ITP entry, or found no candidate
   * - ``itp_useful_reset``
     - u2
     - The commit cleared every ITP useful bit

``s3_final`` holds the start PC, the block prediction (next PC, end
offset, taken flag, kind, RVC flag, history bits), and for each slot its
valid flag, offset, kind and predicted direction. A slot that is not valid has every
field zero.
