Interface specification
=======================

Desert-BPU predicts one fetch block per cycle and hands the blocks to the
instruction fetch unit through a 64-entry fetch target queue (FTQ). The
execute stage corrects it with redirects, and the reorder buffer retires its
blocks in order with commits, which is when the tables learn. This page
specifies what you see at the ports, fully enough to build a testbench from.
The prediction algorithms and the training rules are in :doc:`prediction`.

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
offset*, the offset of the first halfword of its last instruction. A 4-byte
instruction that starts at offset 15 belongs to the chunk where it starts.

After reset the block clears every table in an initialization sweep of 512
cycles. During reset and the sweep, ``bpu_exu_redirect_ready_o`` and
``bpu_rob_commit_ready_o`` are low and no fetch request or flush is valid.
In the cycle after the sweep's last row both ready signals rise and stay
high until the next reset. The block then waits for a redirect, which is
the *start* and gives the first start PC (see `Redirect`_).

A reset in mid-traffic voids every queue entry and every request in flight.
The fetch unit and the backend must drop their own state for the block when
they see the reset, because no flush is sent.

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
significant bits, as declared in ``rtl/dbp_pkg.sv``. ``fetch_req_t`` is 87
bits, ``redirect_t`` 55 bits and ``commit_t`` 69 bits.

.. list-table:: ``fetch_req_t``
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``idx``
     - 86:81
     - FTQ entry of the block
   * - ``start_pc``
     - 80:43
     - First instruction of the block
   * - ``end_offset``
     - 42:39
     - Offset of the block's last instruction, 15 when the block runs to
       the end of its chunk
   * - ``taken``
     - 38
     - The block ends with a predicted-taken control-flow instruction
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

Fetch request
-------------

The FTQ presents its entries in order. An entry's request can be valid from
the cycle in which its block is in prediction stage s1. A request is taken
in a cycle in which ``bpu_ifu_req_valid_o`` and ``ifu_bpu_req_ready_i`` are
both high. The request is not held stable while ready is low: a flush, an
override or a redirect can withdraw it or change its payload, and the
fetch unit takes whatever is presented in a cycle with both high.

The first request of a block carries the micro-BTB's guess. When stage s2
finds that the final prediction differs, the entry is rewritten and sent
again, after a flush that names it.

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
end offset. It must come at least four cycles after *X*'s first fetch
request was taken, and never names an entry that an earlier redirect
flushed. Its effect on *X* depends on the kind:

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
name the oldest live entry, and must come at least four cycles after the
entry's first fetch request was taken and at least one cycle after its last
redirect. Its contents must agree with the block as predicted or as its
last redirect corrected it: the taken control-flow instruction is the one
the block ends with, and ``cond_mask`` holds only branches up to it. The
design does not check this, and a commit that disagrees leaves the return
stack and the tables in an unspecified state. The entry is freed in the
cycle the commit is taken, and its
table training runs in the four-stage update pipeline that follows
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
the same cycle raise both.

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
     - 0x44420101
     - Block identifier and release
   * - 0x004
     - ``CTRL``
     - RW
     - 0x0000001F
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

Counters run from *n* = 0 to 23, so the last mapped address is 0x0FC.

.. list-table:: ``ID``
   :header-rows: 1

   * - Bits
     - Field
     - Value
     - Meaning
   * - 7:0
     - ``MINOR``
     - 0x01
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
   * - 13:8
     - ``REDIRECT_IDX``
     - RO
     - Index of the first redirect dropped while ``REDIRECT`` was clear
   * - 21:16
     - ``COMMIT_IDX``
     - RO
     - Index of the first commit dropped while ``COMMIT`` was clear

An error bit is set in the cycle after the error and captures the index if
it was clear. Writing 1 clears it, and the index keeps its value until the
next capture. An error in the cycle of the clearing write wins: the bit
stays set and takes the new index.

Enables
~~~~~~~

Each block takes the five enables of ``CTRL`` as they are in the cycle it
leaves stage s0 and reserves its queue entry, and keeps them until it
commits or is squashed. A write therefore applies to every block that
reserves its entry after the write's access phase, and to no block
before.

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

The redirect and commit ports stay ready during a flush, and every live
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

An event adds its count in the cycle after it happens unless
``CTRL.FREEZE`` is set in the cycle of the event. ``CMD.CLEAR`` written in
cycle *W* sets every counter to zero at the end of *W*, and events of
cycle *W* and earlier that are not yet counted are lost.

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
       counters are trained from the values read at prediction, so the
       later commit's write wins.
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
