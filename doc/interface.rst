Interface specification
=======================

Desert-BPU predicts one fetch block per cycle and hands the blocks to the
instruction fetch unit through a 64-entry fetch target queue (FTQ). The
execute stage corrects it with redirects, and the reorder buffer retires its
blocks in order with commits, which is when the tables learn. Ahead of
fetch, the block also prefetches the instruction lines of the queued blocks
and carries the instruction cache's misses to the L2. This page specifies
what you see at the ports, fully enough to build a testbench from. The
prediction algorithms and the training rules are in :doc:`prediction`.

Clock, reset and addresses
--------------------------

The block has one clock (``clk_i``, 575 MHz) and one active-low reset
(``rst_ni``). Reset is asserted asynchronously and released through a
two-flop synchronizer, so the block leaves reset on the second rising edge
after ``rst_ni`` rises.

Virtual addresses are 39 bits. Instruction addresses are halfword aligned,
so every PC at the ports carries address bits 38 to 1 (type ``pc_t``, 38
bits). A *chunk* is an aligned 32-byte region, and an *offset* is the
halfword index of an instruction inside its chunk (4 bits). A fetch block
lies inside one chunk. It starts at its start PC and ends at its *end
offset*, the offset of the first halfword of its last instruction, or 15
when it is not taken and runs to the end of its chunk. A 4-byte
instruction that starts at offset 15 belongs to the chunk where it starts.
A block that falls through from it is followed by the block at offset 0 of
the next chunk, whose first instruction is at offset 1. That next PC is
correct.

After reset the block clears every table in an initialization sweep of 512
cycles. The sweep starts in the first cycle out of reset, in which
``apb_pready_o`` rises. During reset and the sweep,
``bpu_exu_redirect_ready_o`` and ``bpu_rob_commit_ready_o`` are low and no
fetch request or flush is valid. Both ready signals rise 512 cycles after
the sweep starts and stay high until the next reset. The block then waits
for a redirect, which is the *start* and gives the first start PC (see
`Redirect`_).

A reset in mid-traffic voids every queue entry and every request in flight.
The fetch unit and the backend must drop their own state for the block when
they see the reset, because no flush is sent. The prefetch ports do not
wait for the sweep (see `Reset of the prefetch ports`_).

Ports
-----

Every payload is a packed struct of ``dbp_pkg``. Fields are listed from the
most significant bit down.

.. list-table:: Ports of ``dbp_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``bpu_ifu_req_valid_o``
     - out
     - 1
     - Fetch request valid
   * - ``ifu_bpu_req_ready_i``
     - in
     - 1
     - Fetch unit takes the request
   * - ``bpu_ifu_req_o``
     - out
     - ``fetch_req_t``
     - Fetch request payload
   * - ``bpu_ifu_flush_valid_o``
     - out
     - 1
     - Fetch flush
   * - ``bpu_ifu_flush_idx_o``
     - out
     - 6
     - First void FTQ entry
   * - ``exu_bpu_redirect_valid_i``
     - in
     - 1
     - Redirect valid
   * - ``bpu_exu_redirect_ready_o``
     - out
     - 1
     - Redirect accepted
   * - ``exu_bpu_redirect_i``
     - in
     - ``redirect_t``
     - Redirect payload
   * - ``rob_bpu_commit_valid_i``
     - in
     - 1
     - Commit valid
   * - ``bpu_rob_commit_ready_o``
     - out
     - 1
     - Commit accepted
   * - ``rob_bpu_commit_i``
     - in
     - ``commit_t``
     - Commit payload
   * - ``bpu_ic_probe_valid_o``
     - out
     - 1
     - Probe valid
   * - ``ic_bpu_probe_ready_i``
     - in
     - 1
     - Instruction cache takes the probe
   * - ``bpu_ic_probe_o``
     - out
     - ``vline_t``
     - Virtual line to look up
   * - ``ic_bpu_probe_rsp_valid_i``
     - in
     - 1
     - Probe response valid
   * - ``ic_bpu_probe_rsp_i``
     - in
     - ``probe_rsp_t``
     - Probe response payload
   * - ``ic_bpu_miss_valid_i``
     - in
     - 1
     - Demand miss valid
   * - ``bpu_ic_miss_ready_o``
     - out
     - 1
     - Demand miss taken
   * - ``ic_bpu_miss_i``
     - in
     - ``pline_t``
     - Physical line of the demand miss
   * - ``bpu_l2_req_valid_o``
     - out
     - 1
     - L2 request valid
   * - ``l2_bpu_req_ready_i``
     - in
     - 1
     - L2 takes the request
   * - ``bpu_l2_req_o``
     - out
     - ``l2_req_t``
     - L2 request payload
   * - ``l2_bpu_fill_valid_i``
     - in
     - 1
     - Fill beat valid
   * - ``bpu_l2_fill_ready_o``
     - out
     - 1
     - Fill beat taken
   * - ``l2_bpu_fill_i``
     - in
     - ``l2_fill_t``
     - Fill beat payload
   * - ``bpu_ic_refill_valid_o``
     - out
     - 1
     - Refill beat valid
   * - ``ic_bpu_refill_ready_i``
     - in
     - 1
     - Instruction cache takes the beat
   * - ``bpu_ic_refill_o``
     - out
     - ``refill_t``
     - Refill beat payload
   * - ``ic_bpu_inval_valid_i``
     - in
     - 1
     - Invalidate the whole instruction cache
   * - ``bpu_ic_inval_ready_o``
     - out
     - 1
     - Invalidation taken
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB3 control
   * - ``apb_paddr_i``
     - in
     - 12
     - APB3 byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     - APB3 write data
   * - ``apb_prdata_o``
     - out
     - 32
     - APB3 read data
   * - ``apb_pready_o``
     - out
     - 1
     - APB3 ready
   * - ``apb_pslverr_o``
     - out
     - 1
     - APB3 error

Each struct is packed in declaration order, the first field in the most
significant bits, as declared in ``rtl/dbp_pkg.sv``. ``fetch_req_t`` is 91
bits, ``redirect_t`` 55 bits and ``commit_t`` 69 bits. The prefetch ports
carry ``probe_rsp_t`` (52 bits), ``l2_req_t`` (55 bits), ``l2_fill_t`` (262
bits) and ``refill_t`` (310 bits). A virtual line ``vline_t`` is 33 bits, PC
bits 37:5 (address bits 38:6), and a physical line ``pline_t`` is 50 bits,
physical address bits 55:6.

.. list-table:: ``fetch_req_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``idx``
     - 90:85
     - FTQ entry of the block
   * - ``start_pc``
     - 84:47
     - First instruction of the block
   * - ``end_offset``
     - 46:43
     - Offset of the block's last instruction, 15 when the block runs to
       the end of its chunk
   * - ``taken``
     - 42
     - The block ends with a predicted-taken control-flow instruction
   * - ``kind``
     - 41:39
     - ``cfi_kind_e`` that the prediction gives the taken instruction,
       ``CfiNone`` when ``taken`` is low
   * - ``rvc``
     - 38
     - The prediction takes the taken instruction to be 2 bytes long, 0
       when ``taken`` is low
   * - ``next_pc``
     - 37:0
     - Start PC of the following block

.. list-table:: ``redirect_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``idx``
     - 6
     - FTQ entry of the redirecting instruction
   * - ``offset``
     - 4
     - Offset of the redirecting instruction in the entry's chunk
   * - ``kind``
     - 3
     - ``cfi_kind_e`` of the instruction, ``CfiNone`` when it is not a
       control-flow instruction
   * - ``taken``
     - 1
     - The instruction was taken (always 1 for jumps, calls and returns)
   * - ``rvc``
     - 1
     - The instruction is 2 bytes long
   * - ``replay``
     - 1
     - With ``CfiNone`` only: the instruction did not complete and is
       fetched again (trap, replay)
   * - ``empty``
     - 1
     - With ``replay`` only: no earlier instruction of the entry remains
   * - ``target``
     - 38
     - Correct next PC

.. list-table:: ``commit_t``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``idx``
     - 6
     - FTQ entry, must be the oldest live entry
   * - ``cond_mask``
     - 16
     - Bit *o* set when a conditional branch at offset *o* retired in the
       block
   * - ``taken_cfi.valid``
     - 1
     - The block ended with a taken control-flow instruction
   * - ``taken_cfi.offset``
     - 4
     - Its offset
   * - ``taken_cfi.kind``
     - 3
     - Its kind, never ``CfiNone``
   * - ``taken_cfi.rvc``
     - 1
     - It is 2 bytes long
   * - ``taken_cfi.target``
     - 38
     - Its target

.. list-table:: ``cfi_kind_e``
   :header-rows: 1

   * - Value
     - Name
     - Instruction
   * - 0
     - ``CfiNone``
     - Not a control-flow instruction
   * - 1
     - ``CfiCond``
     - Conditional branch
   * - 2
     - ``CfiJump``
     - ``jal`` whose destination is neither ``x1`` nor ``x5``
   * - 3
     - ``CfiIjump``
     - ``jalr`` that neither links nor returns
   * - 4
     - ``CfiCall``
     - ``jal`` whose destination is ``x1`` or ``x5``
   * - 5
     - ``CfiRet``
     - ``jalr`` whose source is ``x1`` or ``x5`` and destination is
       neither
   * - 6
     - ``CfiPopPush``
     - ``jalr`` with both, source and destination different link
       registers
   * - 7
     - ``CfiIcall``
     - ``jalr`` whose destination is ``x1`` or ``x5`` and that is not a
       pop-then-push (its source is another register, or the same link
       register)

The kinds follow the return-address hints of the ``jalr`` section in the
RISC-V unprivileged ISA manual (Volume I, "Unconditional Jumps"). No two
kinds cover the same instruction. Compressed forms take the kind of the
instruction they expand to (``c.j`` is a jump, ``c.jr`` an indirect jump
or a return, ``c.jalr`` an indirect call or a pop-then-push).

.. list-table:: ``probe_rsp_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``outcome``
     - 51:50
     - ``ProbePresent`` (0), ``ProbeMissing`` (1) or ``ProbeNoXlate`` (2,
       the instruction TLB holds no translation). The value 3 is not used.
   * - ``pline``
     - 49:0
     - Physical line, meaningful with ``ProbeMissing`` only

.. list-table:: ``l2_req_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``pline``
     - 54:5
     - Physical line requested
   * - ``id``
     - 4:1
     - Miss queue entry that waits for the line
   * - ``prefetch``
     - 0
     - Hint: no demand miss waited for the line when the request was
       formed

.. list-table:: ``l2_fill_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 261:258
     - ID of the request that the beat answers
   * - ``data``
     - 257:2
     - 32 bytes of the line. The block does not look at the data.
   * - ``last``
     - 1
     - Set on beat 1, the second and last beat of the line
   * - ``error``
     - 0
     - The beat's data is not valid

.. list-table:: ``refill_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``pline``
     - 309:260
     - Physical line
   * - ``beat``
     - 259
     - 0 for the lower 32 bytes of the line, 1 for the upper
   * - ``data``
     - 258:3
     - The fill beat's data, unchanged
   * - ``last``
     - 2
     - Set on beat 1
   * - ``error``
     - 1
     - The fill beat's error flag
   * - ``demand``
     - 0
     - A demand miss waits for this line

Fetch request
-------------

The FTQ presents its entries in order. The request of the oldest entry that
fetch has not taken is valid from the cycle in which its block is in
prediction stage s1. A request is taken in a cycle in which
``bpu_ifu_req_valid_o`` and ``ifu_bpu_req_ready_i`` are both high. The
request is not held stable while ready is low: a flush, an override or a
redirect can withdraw it or change its payload, and the fetch unit takes
whatever is presented in a cycle with both high.

The first request of a block carries the micro-BTB's guess. When stage s2
finds that the final prediction differs, the entry is rewritten, and its
request carries the rewritten block from the cycle of the flush that names
it. The request is valid then if fetch has taken every older entry. A
request taken in that cycle is not voided.

The ``kind`` and ``rvc`` fields of a taken block come from the BTB way
that predicted its last instruction. The BTB keeps a partial tag, so that
way can belong to another chunk with a different instruction at the same
offset and the same target. The backend must then redirect the block even
though its end offset and next PC are right (see `Redirect`_).

Fetch flush
-----------

``bpu_ifu_flush_valid_o`` is a one-cycle pulse with the first void entry in
``bpu_ifu_flush_idx_o``. It voids every request taken in an earlier cycle
for that entry and every younger one. A request taken in the same cycle as
the flush is not voided. The fetch unit must accept a flush in any cycle.

A flush is sent in the cycle after every override and every accepted
redirect other than the start. For an override of entry *i* it names *i*,
whether or not *i* had been sent. For a redirect of entry *X* it names *X*
when the redirect voids *X*, and *X* + 1 otherwise. A redirect that
neither voids *X* nor frees a younger entry sends no flush, because no
request beyond *X* exists. This keeps the flush index unambiguous when
all 64 entries are live, where *X* + 1 would be the index of the oldest
entry.

Redirect
--------

A redirect is taken in a cycle in which ``exu_bpu_redirect_valid_i`` and
``bpu_exu_redirect_ready_o`` are both high. Ready is low only during reset
and the initialization sweep that follows it. The backend sends at most one redirect per cycle.

The first redirect after reset is the start. Its index and all fields but
``target`` are ignored, it restores nothing, and the block at ``target``
takes entry 0.

Any later redirect names a live entry *X*: one that has been predicted and
is neither committed nor flushed. A redirect names the instruction that
mispredicted, and ``offset`` must lie between *X*'s start offset and its
end offset. It must come at least four cycles after fetch took the request
of *X* that no later flush voided (a request presented again after an
override starts the count again), and never names an entry that an
earlier redirect flushed.

The backend must redirect the first instruction of each block on the
correct path that its request mispredicts. An instruction is *taken* when
it is a control-flow instruction of any kind but ``CfiCond``, or a
conditional branch that goes to its target. It is mispredicted when:

- it is taken and lies below the end offset;
- it lies at the end offset and is taken while the request's ``taken`` is
  low, or is not taken while ``taken`` is high;
- it is taken at the end offset, and its target differs from the request's
  ``next_pc``, its kind from ``kind`` or its length from ``rvc``;
- it is not taken at the end offset, and ``next_pc`` is neither the
  address after it nor, for a 4-byte instruction at offset 15, offset 0 of
  the next chunk;
- it starts below the end offset and its last halfword lies at or above
  it, unless it is a 4-byte instruction at offset 14 and the request is not
  taken, with end offset 15 and ``next_pc`` at offset 0 of the next chunk.

A redirect carries the instruction's own kind, direction, length and next
PC. Like any redirect, one for a wrong kind or length restores *X*'s
snapshots and applies the instruction's own stack operation, history bits
and loop outcome, and its corrected block starts at the same next PC.

The effect of a redirect on *X* depends on the kind:

.. list-table:: Redirect kinds
   :header-rows: 1

   * - Kind
     - Entry *X* afterwards
     - Corrected block
   * - Any control-flow kind
     - Ends at ``offset``, taken as given, next PC ``target``
     - *X* + 1 at ``target``
   * - ``CfiNone``, ``replay`` low
     - The instruction completes and ends the block: ends at
       ``offset``, not taken, next PC ``target``
     - *X* + 1 at ``target``
   * - ``CfiNone``, ``replay`` high, ``empty`` high or ``offset`` equal to
       the start offset
     - Voided, never trains
     - *X* at ``target``
   * - ``CfiNone``, ``replay`` high, otherwise
     - Ends at ``offset`` − 1, not taken, next PC ``target``
     - *X* + 1 at ``target``

Every entry younger than the corrected block's is freed at once, so a
redirect with the queue full restarts without waiting. The corrected block
is in stage s0 in the cycle after the redirect is taken, and its fetch
request is valid two cycles after it (cycle *t* + 2 for a redirect taken in
*t*) when the fetch unit is ready.

The predictor keeps one queue entry free for a corrected block. Free
entries are counted from the pointers at the start of a cycle, so a commit
taken in a cycle frees its entry for s0 from the next cycle on. The single
exception is a redirect of the block that took that last entry, before any
commit frees one: its corrected block waits in s0 until a commit is taken,
and its request leaves two cycles after that commit.

A redirect that does not name a live entry is dropped and raises an error
event with its index (see `Errors`_). A commit taken in the same cycle
leaves the live range first, so a redirect of the entry committed in the
same cycle is dropped.

Commit
------

A commit is taken in a cycle in which ``rob_bpu_commit_valid_i`` and
``bpu_rob_commit_ready_o`` are both high, at most one per cycle. It must
name the oldest live entry, and must come at least four cycles after fetch
took the entry's request that no later flush voided and at least one cycle
after its last redirect. Its contents must agree with the block as
predicted or as its last redirect corrected it: the taken control-flow
instruction is the one the block ends with, with the kind, length and
target of the request or of that redirect, and ``cond_mask`` holds only
branches up to it. A commit therefore applies to the committed return
stack the operation that its entry applied last. The design does not check
this, and a commit that disagrees leaves the return stack and the tables in
an unspecified state.
The entry is freed in the cycle the commit is taken, and its table
training runs in the four-stage update pipeline that follows
(:doc:`prediction`). A commit that is not for the oldest live entry, or
that comes while no entry is live, is dropped and raises an error event
with its index.

Errors
------

A dropped redirect or commit changes no state of the queue or the tables.
It raises an error event with the offending index in the cycle it is
dropped, which sets a sticky bit of ``ERR`` and counts in
``REDIRECT_ERRORS`` or ``COMMIT_ERRORS`` (see `Registers`_). Redirect and
commit errors are separate events, so a redirect and a commit dropped in
the same cycle raise both. A fill beat dropped as a protocol error (see
`L2 fill`_) sets ``ERR.FILL`` in the same way.

Instruction prefetch
--------------------

When fetch stalls on an instruction-cache miss, the predictor keeps running
and the FTQ fills with blocks that fetch has not reached. The prefetch scan
walks those blocks ahead of fetch, asks the instruction cache whether each
block's line is present (a *probe*), and passes the missing lines to the
miss queue. The miss queue is the block's only path to the L2 for
instruction lines. It also takes the cache's demand misses, so a line is
requested once whoever asks for it, and it passes the fill beats through a
two-beat skid buffer to the cache's refill port. The block owns neither the
instruction cache nor the instruction TLB.

A line is 64 bytes and moves as two 32-byte beats, beat 0 holding the lower
half. A transfer on any of the prefetch ports takes place in a cycle in which
its valid and ready are both high. Every valid, ready and payload that the
block drives on these ports is formed from its registers, with no
combinational path from an input. In the rules below, "at *x*" means during
cycle *x*, and state written "at the end of *x*" is seen from *x* + 1. A
condition is evaluated on the registered state of its cycle unless the rule
says otherwise.

Prefetch scan
~~~~~~~~~~~~~

The scan reads FTQ entries that are final and whose fetch request has not
been taken. This *scan window* starts at the fetch pointer, the oldest entry
that fetch has not requested, and ends before the final pointer, which is one
past the youngest entry that has left s2. Both pointers are 7 bits with wrap,
and a pointer's distance is taken from the fetch pointer modulo 128. A final
pointer at a distance over 64 lies behind the fetch pointer, which is the
normal case when fetch takes each request while its block is in s1, and the
window is then empty. The *end* of the window is the final pointer, or the
fetch pointer when the window is empty.

The scan keeps a prefetch pointer and a scan register that holds one entry
and the lines of it already done. An entry needs line A, which is bits 37:5
of its start PC. It also needs line B = A + 1 when the block is taken, its
end offset is 15, bit 4 of its start PC is set (the upper chunk of the line)
and its taken instruction is 4 bytes long (the BTB's ``rvc`` bit of the
final prediction's taken slot is clear), because that instruction runs into
the next line. Line A is looked at first.

Each cycle the scan takes these steps in order, from the pointers and the
state registered in that cycle:

#. A prefetch pointer at a distance over 64 is taken to be the fetch
   pointer, and one at a greater distance than the end of the window is
   taken to be the end. This is how the pointer follows fetch when fetch
   passes it, and how it moves back when an override or a redirect moves
   the BPU pointer behind it.
#. A held entry outside the window is dropped.
#. With ``CTRL.PF_EN`` set, the current line of the held entry is looked
   at. A line equal to a line in the filter is done in this cycle.
   Otherwise a probe for it is presented when the miss queue has room (see
   `Miss queue budget`_), and the line is done in the cycle the probe is
   taken.
#. With ``PF_EN`` set, when no entry is held, the held entry was dropped in
   step 2 or its last line is done in this cycle, and the pointer of step
   1 lies inside the window, the entry it names is read and held from the
   next cycle, and the pointer advances by one. Otherwise the pointer
   keeps the value of step 1.

The scan therefore moves at most one entry per cycle, and an entry read at
*x* can be probed from *x* + 1. The filter holds the lines of the last 8
probes taken and replaces the oldest. A probe taken at *x* is in the filter
from *x* + 1. The filter is empty after reset. An invalidation taken at *y*
empties it from *y* + 1, and a probe taken at *y* does not enter it.

The scan reads ``PF_EN`` in every cycle, so a write whose access phase is in
cycle *W* stops or restarts it from *W* + 1. With ``PF_EN`` clear no line is
looked at, no entry is read and no probe is presented, but steps 1 and 2
still apply. The scan register keeps its entry unless step 2 drops it, and
when ``PF_EN`` is set again the scan goes on from where it stands. Probes already taken are
answered and handled as usual, and the miss queue and the demand path work
the same with ``PF_EN`` clear.

Probe
~~~~~

``bpu_ic_probe_valid_o`` is high when ``PF_EN`` is set, the scan register
holds an entry inside the window, the entry's current line is not in the
filter and the miss queue grants room. ``bpu_ic_probe_o`` carries the line.
The probe is not held: it can be withdrawn in any cycle before it is taken,
when its entry is dropped or room is lost, and a later probe can carry
another line. ``PF_PROBES`` counts the probes taken.

The cache answers a probe taken at *p* at *p* + 2 (``ProbeLatency``) with
``ic_bpu_probe_rsp_valid_i``, and the block takes every response. The
outcome decides what follows:

.. list-table:: Probe outcomes
   :header-rows: 1

   * - Outcome
     - Action
   * - ``ProbePresent``
     - Counted in ``PF_PRESENT``
   * - ``ProbeNoXlate``
     - Counted in ``PF_NO_XLATE`` and dropped, because a prefetch does not
       start a page walk
   * - ``ProbeMissing``
     - The physical line enters the miss queue's compare stage at *p* + 2
       as a prefetch, with the FTQ index of the probe's entry

Demand miss
~~~~~~~~~~~

The cache presents a demand miss on ``ic_bpu_miss_valid_i`` with its
physical line in ``ic_bpu_miss_i`` and holds it until it is taken, or until
the line is installed (rule 3 under `Rules for the instruction cache and the
L2`_).
``bpu_ic_miss_ready_o`` is high at *x* when the block is out of reset, no
probe response is due at *x* (no probe was taken at *x* − 2), and the budget
below has space. A demand miss and a missing probe response therefore never
enter the queue in the same cycle. A demand miss whose line is already in
the queue waits in the same way, because the queue compares one line per
cycle. ``DEMAND_MISSES`` counts the demand misses taken.

Miss queue
~~~~~~~~~~

The queue has 16 entries, and an entry's number is the ID of its L2 request.
An entry holds a physical line, the FTQ index of the probe that opened it, a
state and four flags: *demand* (a demand miss waits for the line),
*prefetch* (a probe opened it), *stale* (its data was read before an
invalidation) and *error* (a beat with the error flag was taken from the
L2). An entry is *live* in every state but ``FREE``.

.. list-table:: Entry states
   :header-rows: 1

   * - State
     - Meaning
   * - ``FREE``
     - Unused
   * - ``WAIT``
     - Waiting to be loaded into the L2 request register
   * - ``ISSUED``
     - In the request register or taken by the L2, no beat taken yet
   * - ``FILL1``
     - Beat 0 taken from the L2
   * - ``FILLED``
     - Both beats taken from the L2, the last beat not yet out of the skid
       buffer
   * - ``RETIRING``
     - The cache has taken the last beat. The entry stays matchable for
       ``MqRetireCycles`` (2) cycles.

A new line is compared at *a* and written at *a* + 1. At most one line enters
the compare stage at *a*: the demand miss taken at *a*, or else the missing
probe response of *a*. The stage compares it with the line of every live
entry at *a* and with the line that the write stage opens at *a*, and
decides:

.. list-table:: Compare stage
   :header-rows: 1

   * - New line
     - Matches
     - Decision
   * - Prefetch
     - The write stage's line, whether it opens an entry or merges into
       one, or a live entry that is not stale or has its demand flag
       (``RETIRING`` included)
     - Dropped
   * - Prefetch
     - Nothing of the above
     - Opens an entry
   * - Demand
     - The line the write stage opens, or a live entry that is neither
       stale nor ``RETIRING``
     - Merges into that entry
   * - Demand
     - Nothing of the above
     - Opens an entry

A line that opens takes the lowest-numbered entry that is ``FREE`` at *a*,
other than the one the write stage opens at *a*. The write stage acts at the
end of *a* + 1, and nothing cancels it. An opened entry becomes ``WAIT``
with its line, its demand or prefetch flag, the FTQ index for a prefetch,
and the youngest age. A merge sets the demand flag of its entry, and a merge
into an entry that is ``ISSUED``, ``FILL1`` or ``FILLED`` at *a* + 1 and has
no demand flag counts in ``DEMAND_LATE``.

Miss queue budget
~~~~~~~~~~~~~~~~~

For a cycle *x*, let *free* be the number of ``FREE`` entries, *wopen* 1
when the write stage opens an entry, *inflight* the number of probes taken
at *x* − 1 and *x* − 2, and *due* 1 when a probe was taken at *x* − 2. Then:

* ``bpu_ic_miss_ready_o`` is high when the block is out of reset, *due* is
  0, and *free* − *wopen* − *inflight* ≥ 1.
* The scan has room when *free* − *wopen* − *inflight* ≥ 3, keeping
  ``MqDemandReserve`` (2) entries for demand misses, and no demand miss was
  valid and not taken at *x* − 1.

Every missing probe response finds a free entry. A demand miss waits at
most three cycles for probe responses, because a probe can still be taken
in the first cycle in which the miss is presented. Beyond that it waits
only while other demand lines hold the entries that the scan leaves free.

L2 request
~~~~~~~~~~

A request register holds one request and presents it on
``bpu_l2_req_valid_o`` until it is taken, with its payload held. When the
register is empty at *x*, or its request is taken at *x*, it loads at the end
of *x* the entry chosen among the ``WAIT`` entries at *x* that are not freed
at *x* by a redirect or an invalidation: those with the demand flag first,
then the oldest. An entry's age is the cycle in which it was opened and is
kept through merges and through a reissue. The entry becomes ``ISSUED`` at
the end of *x*. The request carries the entry's line, its number as ``id``,
and ``prefetch`` set when the entry has no demand flag at *x*.

An entry written by the write stage at *x* can be chosen from *x* + 1, so
with an idle queue a demand miss taken at *a* is requested at *a* + 3 and a
probe taken at *p* whose line is missing at *p* + 5. Requests leave one per
cycle while the L2 takes them. ``PF_ISSUED`` counts the requests taken with
``prefetch`` set.

L2 fill
~~~~~~~

``bpu_l2_fill_ready_o`` is high when the block is out of reset and the skid
buffer holds fewer than two beats. A beat taken at *f* is accepted when its
entry is in one of these two states at *f*:

* ``ISSUED``, with its request taken by the L2 in an earlier cycle, and
  ``last`` clear: this is beat 0, and the entry becomes ``FILL1``.
* ``FILL1`` and ``last`` set: this is beat 1, and the entry becomes
  ``FILLED``.

An accepted beat enters the skid buffer, and its error flag is ORed into the
entry's. When the last beat of a line with the error flag on either beat is
accepted, ``FILL_ERRORS`` counts the line, stale or not.

Any other beat is a fill protocol error: an ID whose entry is ``FREE``,
``WAIT``, ``FILLED`` or ``RETIRING``, an ID whose request the L2 has not yet
taken, a beat with ``last`` set for an ``ISSUED`` entry, or one with
``last`` clear for a ``FILL1`` entry. The beat is taken and dropped, the
entry does not change, ``FILL_PROTOCOL_ERRORS`` counts it, and ``ERR.FILL``
records the ID as described under `Registers`_.

Refill
~~~~~~

The skid buffer is a two-beat FIFO, and a beat taken from the L2 at *f* can
reach the refill port at *f* + 1. The beat at its head is dropped (popped
without being presented) when its entry is stale. Otherwise it is presented
on ``bpu_ic_refill_valid_o`` and popped when taken. ``bpu_ic_refill_o``
carries the entry's line, the beat number, the data, ``last``, the beat's
own error flag and the entry's demand flag as it stands in the cycle.
Lines leave in the order in which they were filled, and no beat of another
line comes between the two beats of a line, because the L2 sends them that
way.

A presented beat is held until it is taken, with two exceptions:

* In a cycle in which the write stage merges a demand miss into the head's
  entry, the head is neither presented nor dropped, and it comes back in
  the next cycle with ``demand`` set. This ensures that the last beat's
  demand flag covers every merged demand miss.
* A beat 0 is not presented at *x* when ``ic_bpu_inval_valid_i`` was high at
  *x* − 1, and a beat 0 presented earlier and not taken is then withdrawn.
  This lets a waiting invalidation in between two lines.

When the last beat of a line leaves the skid buffer at *x*, its entry
changes as follows:

.. list-table:: Last beat
   :header-rows: 1

   * - Last beat at *x*
     - Entry
   * - Taken, entry's error flag clear
     - ``RETIRING`` at *x* + 1 and *x* + 2, ``FREE`` from *x* + 3
   * - Taken, entry's error flag set
     - ``FREE`` from *x* + 1
   * - Dropped, no demand flag
     - ``FREE`` from *x* + 1
   * - Dropped, demand flag set
     - ``WAIT`` from *x* + 1 with its stale and error flags clear and its
       age kept, so the line is requested again for the demand miss

``STALE_DROPS`` counts each line whose last beat is dropped. The retiring
window exists because a probe taken up to the cycle in which the cache takes
the last beat can read the tags before the install and report the line
missing. Its response meets the ``RETIRING`` entry and is dropped. A line
with an error is not installed, so its entry frees at once.

Redirects
~~~~~~~~~

A redirect taken at *t*, other than the start, frees FTQ entries, and at
*t* + 1 the queue frees the prefetches that only those entries wanted. Every
``WAIT`` entry without a demand flag whose FTQ index *i* satisfies
(*i* − *first*) mod 64 < *count* becomes ``FREE`` at the end of *t* + 1.
Here *first* is the fetch flush index of the redirect, and *count* the
number of FTQ entries it frees (the BPU pointer before the redirect minus
the first void pointer). A redirect that frees no FTQ entry frees nothing
here. ``PF_FLUSHED`` counts the entries freed, up to 16 in one cycle.

An entry that the write stage merges into at *t* + 1, or that the demand
line in the compare stage at *t* + 1 matches, is kept. Lines still in the
probe pipeline or the compare and write stages at *t* + 1 are not freed, and
issued entries run to completion because an L2 request cannot be withdrawn.
Overrides free no entry, because they void only blocks that are not yet
final, which the scan never reads.

Invalidation
~~~~~~~~~~~~

``ic_bpu_inval_valid_i`` asks the block to clear the instruction-cache lines
it is handling, as for ``fence.i``. ``bpu_ic_inval_ready_o`` is high at *x*
when the block is out of reset, no line is mid-way on the refill port (beat
0 taken by the cache and beat 1 not yet), and no beat 0 is presented at *x*.
An invalidation taken at *y* has these effects at the end of *y*:

* Every ``WAIT`` entry without a demand flag becomes ``FREE``, with the
  same two exceptions as for a redirect.
* Every ``ISSUED``, ``FILL1`` and ``FILLED`` entry is marked stale, beats
  already in the skid buffer included. A request still in the request
  register is sent, and the line's beats are taken from the L2 and dropped
  at the skid buffer's head.
* Every ``RETIRING`` entry becomes ``FREE``, because the cache no longer
  holds its line.
* The scan's filter is empty from *y* + 1.

A ``WAIT`` entry with a demand flag, including one loaded into the request
register at *y*, is not marked stale, and its request leaves after the
invalidation. A stale entry with a demand flag is requested again once its
stale line has drained. No line read before an invalidation is therefore
installed after it, and every demand miss taken still gets one refill of
its line, provided the invalidations leave it a whole round trip (the L2
taking the request, its latency and the refill port). Invalidations that
come closer together than that can keep a demand line stale and requested
again without bound.

Same-cycle rules
~~~~~~~~~~~~~~~~

Where two of the rules above act on one entry in one cycle, the outcome is:

.. list-table:: Rules that meet on one entry
   :header-rows: 1

   * - Rules in one cycle
     - Outcome
   * - A redirect or an invalidation frees a ``WAIT`` entry that the write
       stage merges into, or that the compare stage's demand line matches
     - The entry is kept and gets the demand flag
   * - A redirect or an invalidation frees a ``WAIT`` entry that would be
       chosen for the request register
     - The entry is freed and another is chosen
   * - A redirect and an invalidation free the same entry
     - The entry is freed, and ``PF_FLUSHED`` counts it
   * - An invalidation and the drop of a stale last beat
     - The drop decides: the entry becomes ``FREE``, or ``WAIT`` and not
       stale when it has a demand flag
   * - An invalidation and the end of a retiring window
     - The entry becomes ``FREE``
   * - An invalidation and a beat accepted from the L2
     - The entry moves to ``FILL1`` or ``FILLED`` and is marked stale
   * - An invalidation or a fill changes the entry that the compare
       stage chose for a merge, before the write stage
     - The write stage sets the demand flag in whatever state the entry
       has reached. A stale entry then issues again for the demand miss.

Rules for the instruction cache and the L2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block relies on the instruction cache and the L2 to keep the rules
below. Your cache and L2 models must keep them, and bound assertions check
them in simulation.

#. The cache answers a probe from its tags as they stand in the cycle in
   which it takes the probe, exactly ``ProbeLatency`` (2) cycles later and in
   order. It does not send outcome 3.
#. The cache installs a refilled line in the cycle in which it takes the
   line's last beat, so a probe taken in a later cycle reports the line
   present. It installs nothing from a line with the error flag on either
   beat, and a demand refill with an error is an access fault for fetch.
#. The cache presents a demand miss only for a line that its tags lack and
   has at most one demand miss per line outstanding, from the cycle it is
   taken until a last refill beat with the demand flag answers it. It does
   not present a demand miss for a line in a cycle in which it takes a last
   refill beat of that line, with or without an error. A miss for that line
   that has not been taken is withdrawn by that cycle at the latest, and it
   can be withdrawn in any cycle in which the line is mid-way on the refill
   port (beat 0 taken, the last beat not yet). In the cycle of a
   withdrawal ``ic_bpu_miss_valid_i`` is low, and the cache presents a new
   miss later if it still needs the line. Apart from this, it holds a
   demand miss (valid and line stable) until it is taken.
#. A demand miss is answered by the first refill of its line whose last
   beat carries the demand flag. The cache's refill ready does not depend on
   its own demand miss being taken.
#. The cache finishes a line whose beat 0 it has taken, even while its own
   invalidation waits, and holds ``ic_bpu_inval_valid_i`` high until the
   invalidation is taken.
#. The L2 sends the two beats of a line in order (beat 0 with ``last``
   clear, then beat 1 with ``last`` set) and back to back on the channel,
   with no beat of another ID between them, although the valid may drop
   between them. Lines of different IDs can return in any order. The L2
   answers every request it takes with one line, which may carry the error
   flag on either beat, and sends no beat for a request it has not taken.
#. The cache and the L2 share the block's reset. A reset drops every probe,
   demand miss, request, fill and refill in flight on these ports, and the
   L2 sends no fill for a request taken before the reset.

Protocol models
~~~~~~~~~~~~~~~

The miss queue's rules are model-checked in Murphi with ``make model``,
which runs outside CI. ``dv/protocol/mq_messages.m`` models the messages
between the scan, the queue, the cache and the L2, and treats a message that
a state does not expect as an error. ``dv/protocol/mq_pipeline.m`` follows the
queue cycle by cycle, with the compare and write stages, the budget, the
request register, the skid buffer and the retiring window. Both run at three
entries, one of them kept for demand misses, and two lines. Their L2 returns
lines in any order, with or without errors, and their cache keeps rules 1 to
6 and can evict any line in any cycle. They leave out the filter, the FTQ
indices (a redirect frees any one waiting prefetch entry per cycle) and
reset.

The models check that no line has two live requests (entries not stale in
``ISSUED``, ``FILL1`` or ``FILLED``), that every demand miss taken is held
by an entry with its demand flag until its refill, and that the queue can
always drain. The pipeline model also checks that no refill reaches a cache
that holds the line, that a demand refill answers an outstanding miss, that
no line read before an invalidation is installed after it, that a new line
always finds an entry, and that beats arrive only in the states that expect
them. It passes every property in about 4.9 million states. Three rules come
from its counterexamples:

* A probe response is dropped when it matches the write stage's line while
  the write stage merges, not only when it opens. Otherwise a response that
  arrives while a demand miss merges into an entry that an invalidation has
  just marked stale opens a second request for the line.
* A stale entry that returns to ``WAIT`` for its demand miss also clears its
  error flag. Otherwise a clean refill of the reissued line skips the
  retiring window, and a probe that races the install opens a request for a
  line that the cache holds.
* The cache withdraws a waiting demand miss by the cycle in which it takes
  the last beat of that line (rule 3). A cache that refuses the beat so as
  to keep its miss deadlocks with a full queue, because the miss is never
  taken and the beat never leaves the skid buffer.

Reset of the prefetch ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The prefetch ports are in the block's one reset domain. During reset, and
until the synchronizer releases the block in the cycle in which
``apb_pready_o`` rises, ``bpu_ic_miss_ready_o``, ``bpu_l2_fill_ready_o`` and
``bpu_ic_inval_ready_o`` are low, and the probe, L2 request and refill
valids are low. Reset empties the miss queue, the request register, the skid
buffer, the probe pipeline, the scan register and the filter, clears
``ERR.FILL`` and sets the prefetch pointer to 0.

These readys do not wait for the initialization sweep. In the first cycle
after the release the three readys are high, and a demand miss, an
invalidation or a fill beat presented in that cycle is taken. A fill beat
in that cycle names no issued entry, so it is a protocol error. The scan
presents no probe before the start redirect has been taken and its blocks
have become final.

A reset in mid-traffic drops every transfer in flight on these ports, and
the block keeps none of its lines or requests. The cache and the L2 must
drop theirs (rule 7), because entry numbers are reused as L2 IDs after the
reset.

Registers
---------

The register port is APB3 with 32-bit data and a 12-bit byte address. It
has no wait states: ``apb_pready_o`` is high whenever the block is out of
reset and low during reset, so no transfer is taken while the block is in
reset. A transfer completes in its access phase. Read data and
``apb_pslverr_o`` are taken from the register state as it was in the
cycle of the setup phase, and a write takes effect at the end of the
access phase. ``apb_prdata_o`` is zero outside the access phase of a read.

An access to an address that is not in the map below, or whose two low bits
are not zero, completes with ``apb_pslverr_o`` high, reads zero and changes
nothing. A write to a read-only register is ignored and completes without
an error. Reserved bits read zero and ignore writes.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x44420102
     - Block identifier and release
   * - 0x004
     - ``CTRL``
     - RW
     - 0x0000003F
     - Enables and counter freeze
   * - 0x008
     - ``CMD``
     - WO
     - 0x00000000
     - Table flush and counter clear, reads zero
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x00000001
     - Sweep and start state
   * - 0x010
     - ``ERR``
     - RW1C
     - 0x00000000
     - Sticky errors and their indices
   * - 0x040 + 8 *n*
     - ``CNT_LO[n]``
     - RO
     - 0x00000000
     - Counter *n*, bits 31:0
   * - 0x044 + 8 *n*
     - ``CNT_HI[n]``
     - RO
     - 0x00000000
     - Counter *n*, bits 63:32, as sampled by the last ``CNT_LO`` read

Counters run from *n* = 0 to 33, so the last mapped address is 0x14C.

.. list-table:: ``ID``
   :header-rows: 1

   * - Bits
     - Field
     - Value
     - Meaning
   * - 7:0
     - ``MINOR``
     - 0x02
     - Minor release number
   * - 15:8
     - ``MAJOR``
     - 0x01
     - Major release number
   * - 31:16
     - ``PART``
     - 0x4442
     - Part number of the block

.. list-table:: ``CTRL``
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Meaning
   * - 0
     - ``UBTB_EN``
     - 1
     - The micro-BTB guesses and learns
   * - 1
     - ``TAGE_EN``
     - 1
     - The tagged tables predict and train
   * - 2
     - ``LOOP_EN``
     - 1
     - The loop predictor predicts and trains
   * - 3
     - ``RAS_EN``
     - 1
     - The return stack predicts and follows calls and returns
   * - 4
     - ``ITP_EN``
     - 1
     - The indirect target predictor predicts and trains
   * - 5
     - ``PF_EN``
     - 1
     - The prefetch scan probes the lines of queued blocks
   * - 8
     - ``FREEZE``
     - 0
     - The counters hold their values

.. list-table:: ``CMD``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``FLUSH``
     - Writing 1 starts a table flush. Ignored when ``STATUS.BUSY`` is set
       in the cycle of the write's access phase.
   * - 1
     - ``CLEAR``
     - Writing 1 clears every counter

.. list-table:: ``STATUS``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - A sweep runs, after reset or for a table flush
   * - 1
     - ``RUNNING``
     - The start redirect has been taken

.. list-table:: ``ERR``
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - ``REDIRECT``
     - RW1C
     - A redirect was dropped
   * - 1
     - ``COMMIT``
     - RW1C
     - A commit was dropped
   * - 2
     - ``FILL``
     - RW1C
     - A fill beat was dropped as a protocol error
   * - 13:8
     - ``REDIRECT_IDX``
     - RO
     - Index of the first redirect dropped while ``REDIRECT`` was clear
   * - 21:16
     - ``COMMIT_IDX``
     - RO
     - Index of the first commit dropped while ``COMMIT`` was clear
   * - 27:24
     - ``FILL_ID``
     - RO
     - ID of the first fill beat dropped while ``FILL`` was clear

An error bit is set in the cycle after the error and captures the index or
ID if it was clear. Writing 1 clears it, and the field keeps its value until
the next capture. An error in the cycle of the clearing write wins: the bit
stays set and takes the new value.

Enables
~~~~~~~

Each block takes the five enables of ``CTRL`` as they are in the cycle it
leaves stage s0 and reserves its queue entry, and keeps them until it
commits or is squashed. A write therefore applies to every block that
reserves its entry after the write's access phase, and to no block
before. ``PF_EN`` is not taken per block. The prefetch scan reads it in
every cycle (see `Prefetch scan`_).

.. list-table:: A block with a part disabled
   :header-rows: 1

   * - Part off
     - Prediction
     - Training at commit
   * - Micro-BTB
     - The guess is the fall-through with no history bits, as on a miss. The
       final prediction is unchanged, so only overrides differ.
     - The block does not write the micro-BTB in s3.
   * - TAGE
     - The tagged tables give no direction, so a conditional slot takes
       the loop predictor's direction where it overrides and the bimodal
       direction otherwise. The block records no provider or alternate.
     - No tagged-table counter, useful counter, allocation, failed
       allocation, alternate-use counter or LFSR change. The bimodal base
       trains every conditional slot, as the provider.
   * - Loop predictor
     - The lookup misses for both slots: no override, no speculative count
       change in s2, and nothing applied to the loop counts if the block
       is redirected.
     - No loop entry is trained, allocated or aged.
   * - Return stack
     - A return or pop-then-push takes the BTB target. The block pushes and
       pops nothing in s2, and a redirect of the block restores the top
       of stack from its snapshot and applies no operation.
     - The committed stack is not changed. A pop finding the stack empty
       is not an underflow.
   * - ITP
     - The ITP memories are not read, an indirect slot takes the BTB
       target, and the block records an all-zero ITP meta. The path
       history and the ITP's folded histories still shift, so they are
       exact when the ITP is enabled again.
     - No ITP entry, useful bit, allocation, failed allocation or LFSR
       change.

The main BTB and the bimodal base cannot be disabled.

Table flush
~~~~~~~~~~~

Writing ``CMD.FLUSH`` reruns the initialization sweep over every table:
the main BTB with its replacement state and recent-allocation buffer, the
micro-BTB, the bimodal base, the tagged tables with their useful counters,
the alternate-use counter and the failed-allocation counter, the ITP
tables with their useful bits and the ITP's failed-allocation counter,
and the loop predictor's entries with their speculative counts. Both
allocation LFSRs (TAGE's and the ITP's), the global history, the path
history and the return stack are left alone. For a write whose access phase is in cycle
*W*, the sweep runs from cycle *S* = *W* + 2 for 512 cycles, and
``STATUS.BUSY`` reads 1 from *S* until the sweep ends.

No block enters s0 during the sweep. Blocks that entered s0 before *S*
finish their prediction from the tables as they were and are sent to fetch
as usual, and prediction resumes after the sweep from the next PC that the
PC register holds, without a new start redirect. A redirect taken during
the sweep restores the history and the return stack as usual and sets the
next PC, and its corrected block waits in s0 for the end of the sweep.

The table flush leaves the prefetcher and the miss queue alone. The
redirect and commit ports stay ready during a flush, and every live
entry stays live. A commit of an entry that entered s0 before *S* trains
the tables only if its update stage u2 comes before *S*; otherwise it
trains nothing, now or after the sweep. Such a commit still updates the
committed return stack and counts as a commit. Entries that enter s0
after the sweep train as usual.

Counters
~~~~~~~~

Each counter is 64 bits and wraps. ``CNT_LO[n]`` reads bits 31:0 and
copies bits 63:32 of the same counter, taken in the same cycle, into a
shared holding register, which ``CNT_HI[n]`` reads for any *n*. Read
``CNT_LO`` first and then ``CNT_HI`` to get a value without tearing.

An event of cycle *e* is included in a read whose setup phase is in cycle
*e* + 1 or later, unless ``CTRL.FREEZE`` is set in *e*. ``CMD.CLEAR``
written in cycle *W* sets every counter to zero at the end of *W*, and the
events of *W* are lost.

.. list-table:: Counters
   :header-rows: 1

   * - *n*
     - Name
     - Counts
   * - 0
     - ``BLOCKS``
     - Blocks whose final prediction is written into the queue in s3
   * - 1
     - ``OVERRIDES``
     - Overrides of the micro-BTB's guess in s2
   * - 2 to 8
     - ``REDIRECTS[k]``
     - Redirects taken and not dropped, by ``kind`` = *k* = *n* − 2 for
       kinds 0 to 6 (kind 7 is counter 19). The start counts by its
       ``kind`` field.
   * - 9
     - ``COMMITS``
     - Commits taken and not dropped
   * - 10
     - ``BTB_ALLOCS``
     - New BTB entries allocated at commit
   * - 11
     - ``TAGE_ALLOCS``
     - Tagged-table allocations, one per slot
   * - 12
     - ``TAGE_ALLOC_FAILS``
     - Failed allocations, one per slot
   * - 13
     - ``USEFUL_RESETS``
     - Resets of every useful counter
   * - 14
     - ``LOOP_OVERRIDES``
     - Slots of blocks written in s3 whose direction came from the loop
       predictor, slot 1 included when slot 0 is taken
   * - 15
     - ``LOOP_ALLOCS``
     - Loop entries allocated, one per slot
   * - 16
     - ``RAS_UNDERFLOWS``
     - Blocks written in s3 that pop the return stack with a count of 0
   * - 17
     - ``REDIRECT_ERRORS``
     - Redirects dropped
   * - 18
     - ``COMMIT_ERRORS``
     - Commits dropped
   * - 19
     - ``REDIRECTS[7]``
     - Redirects taken and not dropped of ``kind`` 7 (``CfiIcall``)
   * - 20
     - ``ITP_PROVIDED``
     - Blocks written in s3 that end with their indirect slot, taken to a
       target that the ITP gave from a tagged table
   * - 21
     - ``ITP_ALLOCS``
     - ITP entries allocated, at most one per commit
   * - 22
     - ``ITP_ALLOC_FAILS``
     - ITP allocations that found no candidate
   * - 23
     - ``ITP_USEFUL_RESETS``
     - Resets of every ITP useful bit
   * - 24
     - ``PF_PROBES``
     - Probes taken by the instruction cache
   * - 25
     - ``PF_PRESENT``
     - Probe responses with ``ProbePresent``
   * - 26
     - ``PF_NO_XLATE``
     - Probe responses with ``ProbeNoXlate``
   * - 27
     - ``PF_ISSUED``
     - L2 requests taken with ``prefetch`` set
   * - 28
     - ``PF_FLUSHED``
     - Prefetch entries freed by a redirect before their request was
       formed
   * - 29
     - ``DEMAND_MISSES``
     - Demand misses taken
   * - 30
     - ``DEMAND_LATE``
     - Demand misses merged into a prefetch entry that had issued its
       request
   * - 31
     - ``FILL_ERRORS``
     - Lines with the error flag on either beat, counted when their last
       beat is accepted
   * - 32
     - ``STALE_DROPS``
     - Stale lines whose last beat was dropped at the skid buffer
   * - 33
     - ``FILL_PROTOCOL_ERRORS``
     - Fill beats dropped as protocol errors

The C header ``include/dbp_regs.h`` gives the map as offsets, bit masks and
counter numbers.

Requests that meet
------------------

.. list-table:: Outcome where requests meet on one entry, row or port
   :header-rows: 1

   * - Case
     - Outcome
   * - A redirect and a commit update of one table row in the same cycle
     - Table memories are written in update stage u3. A read issued in
       the cycle of a write returns the old row, and a read issued later
       returns the new one. The corrected block reads its rows in s0, one
       cycle after the redirect, so it sees every commit whose u3 came
       before that cycle.
   * - A redirect in the cycle of an s2 override
     - The redirect wins. The overriding block is younger than the
       redirected entry and is squashed with every other block in flight.
   * - Back-to-back redirects
     - Each is applied in its cycle. The later one squashes the first
       one's corrected block.
   * - A redirect with the queue full
     - Entries younger than the corrected block are freed in the same
       cycle and the corrected block enters s0 in the next cycle, except
       in the case stated under `Redirect`_.
   * - A redirect and a commit of other entries in the same cycle
     - Both are applied. The commit frees the oldest entry first.
   * - A redirect and a commit of the same entry in the same cycle
     - The commit is applied and the redirect is dropped as an error.
   * - A fetch request and a flush in the same cycle
     - The flush voids earlier requests only.
   * - Two commits of one table row in consecutive cycles
     - Each commit sees every earlier commit's flop-held state. Memory
       counters are trained from the values read at prediction, so where
       both commits write the same counter or entry, the later commit's
       write wins. What only the earlier commit writes is kept.
   * - The first cycle after the sweep
     - Both ready signals are high, and a redirect in that cycle is taken
       as the start.
   * - A redirect and a commit update of one ITP row in the same cycle
     - As for every table memory: the ITP is written in u3, and the
       corrected block reads in s0, so it sees the update only if that u3
       came before its s0 cycle.
   * - Two commits of one ITP row in consecutive cycles
     - The later commit sees the earlier one's useful bits, failed
       allocation count and LFSR step. Entries are trained from the
       values read at prediction, so the later commit's u3 write wins,
       even over an entry that the earlier one allocated.
   * - A commit that allocates in TAGE and in the ITP
     - Both allocations are made in u2 and written in u3, each predictor
       with its own LFSR, failed-allocation counter and useful state.
   * - A change of ``CTRL.ITP_EN`` with indirect blocks in flight
     - Every block keeps the enable it took in s0, for its prediction
       and its training, whatever the register holds later.
   * - A demand miss for a line whose prefetch entry is ``WAIT``
     - The demand miss merges. The entry is then requested ahead of the
       prefetch entries, with ``prefetch`` clear, and a redirect no
       longer frees it.
   * - A demand miss for a line whose prefetch entry is ``ISSUED``
     - The demand miss merges and counts in ``DEMAND_LATE``. The request
       keeps the ``prefetch`` bit it was formed with, and the line's
       refill carries ``demand``.
   * - A demand miss for a line whose prefetch entry is ``FILL1`` or
       ``FILLED``
     - The demand miss merges and counts in ``DEMAND_LATE``. A beat of
       the line at the skid buffer's head is withheld in the merge's
       write cycle and presented with ``demand`` set from the next cycle.
   * - A demand miss for a line whose entry is ``RETIRING``
     - No merge. The demand miss opens a new entry and the line is
       requested again, because the cache has lost the line since it
       installed it.
   * - A demand miss for a line whose entry is stale
     - No merge. The demand miss opens a new entry. The stale entry's
       beats are dropped, and the new entry's line is refilled.
   * - A probe response and a demand miss of one line in consecutive
       cycles
     - The second is compared with the write stage's line. A demand miss
       merges into the entry that the prefetch opens, and a prefetch is
       dropped.
   * - A probe response for a line into whose entry the write stage
       merges a demand miss
     - The response is dropped, also when an invalidation has just marked
       the entry stale. The stale entry issues again for the demand miss,
       so the line has one live request.
   * - A demand miss waiting with ready low while the cache takes the
       last beat of its line
     - The cache withdraws the miss in that cycle and installs the line.
       A cache that holds the miss and refuses the beat instead can
       deadlock the queue.
   * - A probe taken while the cache installs its line
     - A probe taken up to the cycle in which the cache takes the last
       beat can report the line missing. Its response meets the entry,
       ``RETIRING`` or earlier, and is dropped without a count. A line
       with an error has no retiring window, and a response for it opens
       a new entry.
   * - An invalidation with lines waiting
     - Prefetch entries are freed. Demand entries are kept and requested
       after the invalidation.
   * - An invalidation with requests issued or lines filling from the L2
     - The entries are marked stale. Their beats are taken from the L2
       and dropped, and an entry with a demand flag is requested again
       once its stale line has drained.
   * - An invalidation with a line in the skid buffer whose beat 0 the
       cache has not taken
     - A beat 0 on offer is withdrawn in the cycle after the invalidation
       becomes valid, the invalidation is taken, and the line's beats are
       dropped as stale.
   * - An invalidation while a line is mid-way on the refill port
     - ``bpu_ic_inval_ready_o`` stays low until the cache takes the
       line's last beat, which it must do while its invalidation waits.
       The line is installed, and the invalidation, taken afterwards,
       frees its ``RETIRING`` entry.
   * - An invalidation while a demand miss waits with ready low
     - The ports do not wait for each other. The demand miss is compared,
       when taken, with the queue as the invalidation left it, so it
       opens a new entry if its line's entry was freed or marked stale.
   * - An override or a redirect that moves the BPU pointer behind the
       prefetch pointer
     - From the next cycle the prefetch pointer moves back to the end of
       the window, and a held entry outside the window is dropped. A
       probe can still be taken in the cycle of the override or redirect.
       A redirect frees the waiting prefetch entries of the freed FTQ
       entries one cycle later, and lines of probes still in flight open
       entries and stay. An override frees no entry.
   * - Fetch passing the prefetch pointer
     - From the next cycle the prefetch pointer jumps to the fetch
       pointer and the held entry is dropped. A probe already taken is
       still answered. If the cache's demand miss for the line came
       first, the prefetch is dropped, and otherwise the demand miss
       merges.
   * - A full queue with probes in flight
     - No probe is presented unless three entries remain beyond the write
       stage and the probes in flight, so every missing response finds an
       entry. The last two entries take demand misses only.
   * - Fills of different IDs out of order
     - Accepted in any order. Lines leave on the refill port in the order
       their beats were taken from the L2.
   * - A fill with an error for a demand line
     - The beats are passed on with their own error flags and with
       ``demand`` set. The cache installs nothing and reports an access
       fault to fetch. The entry frees when the cache takes the last
       beat, with no retiring window, and ``FILL_ERRORS`` counts the
       line.
   * - A fill with an error for a prefetch line
     - As for a demand line, without the fault. A later probe of the line
       reports it missing and opens a new entry.
   * - A fill beat whose ID names no entry waiting for that beat
     - The beat is taken and dropped as a protocol error, and no entry
       changes. The entry's own beats, if any, are still accepted when
       they come.
   * - A beat after a last beat of the same ID
     - Dropped as a protocol error, because the entry is ``FILLED``,
       ``RETIRING`` or ``FREE`` by then.
   * - A reset with fills outstanding
     - The block drops every entry and beat. The L2 must send no fill for
       a request taken before the reset, because a fill for a reused ID
       would be accepted as the new line's data.
   * - ``CTRL.PF_EN`` cleared with probes in flight
     - No probe is presented from the cycle after the write. Probes
       already taken are answered, their missing lines open entries, and
       waiting prefetch entries still issue. Set again, the scan goes on
       from its pointer inside the window.
   * - Backpressure on the refill port
     - The skid buffer fills and ``bpu_l2_fill_ready_o`` drops, so the L2
       holds its beats. Requests still leave, and demand misses are taken
       while the budget allows.
   * - Backpressure on the L2 request channel
     - The request register holds its request and the entries wait. As
       the queue fills, the scan loses room first and demand misses wait
       last.
   * - A redirect that frees a prefetch entry which a demand miss is
       merging into
     - The entry is kept when the write stage merges into it, or the
       compare stage's demand line matches it, in the cycle of the
       release. A demand miss compared later finds the entry freed and
       opens a new one. ``PF_FLUSHED`` counts only the entries freed.
   * - A demand miss and a probe response in one cycle
     - They cannot meet. ``bpu_ic_miss_ready_o`` is low in the cycle in
       which a response is due.
