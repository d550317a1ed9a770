Verification
============

The top level is verified in cocotb on Verilator against a cycle-free
Python reference model. The model is written from :doc:`interface` and
:doc:`prediction` alone. The testbench drives ``dbp_top`` with a fetch
unit model, a backend model that executes a synthetic program, and models
of the instruction cache and the L2 on the prefetch ports, and it
compares every final prediction, the speculative state that every block
saw, every fetch request that survives and every training event with the
model. The design reports only the order of table reads and writes,
through its ``trace`` observation points. Every compared value comes from
the model.

The model covers everything that :doc:`prediction` specifies: the main
BTB, the bimodal base, TAGE with its useful counters and allocation, the
global history and its folded registers, the loop predictor, the return
address stack and the fetch target queue. It also covers the enables, the
table flush and the event counts of :doc:`interface`. The testbench checks the
micro-BTB through its guesses and its timing. The register tests check
every register against a register model of their own, and every counter
against the reference model.

Running the tests
-----------------

``make test`` runs every test under ``dv/tests``. To run the top-level
tests alone, in parallel::

    python3 -m pytest -n 8 dv/tests/test_top.py

You can pick one case by its name, for example
``-k directed-return_stack-214``, and ``python3 -m pytest
dv/tests/test_top_model.py dv/tests/test_top_bench.py`` runs the model and
bench checks that need no simulator. Parallel runs need ``pytest-xdist``.
Without ``-n`` the cases run one after the other.

The simulator is built once in ``build/vtop`` from ``dv/sim.f`` and the
wrapper, with ``--assert`` and ``--x-initial unique``, and is rebuilt only
when a source file or an option changes. The build keeps the design hidden
from VPI, so the bench can only see the wrapper's ports. The other workers
wait while the first one builds, so the build uses every core. On eight
cores the build takes about half a minute, and ``dv/tests/test_top*.py``
holds 223 tests. Each case runs in its own folder under
``build/vtop/runs``. Set ``TOP_DEBUG=1`` to log the transfers and
observation events of every cycle.

Every top-level test runs with the instruction-cache and L2 models of
`Instruction prefetch`_, and the fetch model waits for its own cache
misses. Five cases are the exception, listed in ``CASE_MEMORY`` of
``dv/tests/test_top.py``: ``counters_model-alloc_fail-708``,
``useful_reset-useful_reset-905``, ``slot_events-alloc_fail_two_slots-906``,
``useful_reset-itp_useful_reset-1208`` and ``meetings-random51-1101``.
Each of them lines one event up with the blocks in flight (a failed
allocation, a useful reset with 8 or more entries live and a redirect
near it, or a redirect moved onto a commit), and with fetch stalled on
its misses the event no longer met the traffic it needs. In these cases fetch
keeps its own random backpressure and does not wait for its misses, while
the cache still raises every demand miss and checks its refill.

Reference model
---------------

The package ``dv/model`` holds the tables, the speculative state with its
per-entry checkpoints, and the queue of predicted entries.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``Btb``
     - Memory ways (valid, tag, offset, kind, RVC flag, target), and the
       flop-held valid bits, pseudo-LRU bits and allocation buffer
   * - ``Bimodal``
     - 512 rows of 16 two-bit counters
   * - ``Tage``
     - Six tagged tables in memory, and the flop-held useful counters,
       alternate-use counter, failed-allocation counter and LFSR
   * - ``GlobalHistory``
     - The history bits, newest first, and their folds per table
   * - ``LoopPredictor``
     - 32 entries, the speculative counts and a count snapshot per entry
   * - ``Ras``
     - The committed stack, the speculative top, and one return-address
       slot and one snapshot per queue index, each kept until the next
       write to that index
   * - ``Predictor``
     - The calls below, the live entries with their training meta, and
       the redirect and commit rules

A block passes through the model in four calls. ``lookup`` reads every
table and gives the final prediction, the training meta and what the
block observed. ``speculate`` applies the block's final bits to the
history, loop counts and return stack, after taking its snapshots.
``write_final`` enters the block into the queue. ``redirect`` restores the
history at once and returns the loop and return-stack restore, which
``restore`` applies a cycle later. ``commit_entry`` trains every table,
changes the flop-held state at once and returns the memory writes, which
``apply`` makes.

``lookup`` takes the block's enables (``Enables``, as ``ctrl_en_t`` holds
them), and the entry keeps them in its meta until it commits, so its
speculation, its redirect and its training follow the table of disabled
parts in :doc:`interface`. ``flush`` sweeps every table that a table flush
sweeps. ``commit_entry`` with ``train`` clear changes only the committed
return stack, which is how an entry that entered s0 before a sweep
started commits when its u2 comes at or after that start. ``counters``
gives every counter of the Counters table by name (``REDIRECTS0`` to
``REDIRECTS6`` for ``REDIRECTS[k]``) as the count of events since reset,
without ``FREEZE`` or ``CLEAR``. Overrides and dropped transfers depend on
timing that the model does not know, so the bench reports them through
``note_override``, ``drop_redirect`` and ``drop_commit``.

The scoreboard makes these calls in the order the trace gives. Within one
cycle it runs, in this order: the restore of a redirect taken in the
cycle before, ``speculate`` for the block in s2, ``lookup`` for the block
in s1, and the training of the commit in u2. A table flush is applied
last, in the first cycle of its sweep, so the blocks that entered s0
before the sweep have read every table as it was.

``Ras`` also keeps a list stack with a full copy per entry, and
``cross_check`` compares the two after every operation. A position that
names an entry with no slot raises an error when it is read, and a commit
whose stack operation or return address differs from what its entry
applied last is refused, because :doc:`interface` forbids it. The
scoreboard reports a refused commit as a mismatch.

.. list-table::
   :header-rows: 1

   * - State
     - A block sees
     - A commit writes
   * - BTB, bimodal and TAGE memories
     - Every u3 write of a cycle before its s0
     - In u3
   * - Alternate-use counter, loop entries, committed return stack
     - Every u2 of a cycle before its s1
     - In u2
   * - History
     - The final bits of every older block on its path
     - Never
   * - Loop counts and speculative return stack
     - The s2 update of the older block in s2 in its s1 cycle, and a
       redirect's restore from the cycle after the redirect
     - In u2 (allocation, stack push and pop)

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - Wrapper
     - ``dv/tb/dbp_tb.sv``
     - Flattens the struct ports and the ``trace`` signal of ``dbp_top``
       into named ports, the only signals visible to the bench
   * - Fetch model
     - ``dv/tests/top/top_backend.py``
     - Random backpressure with long stalls, requests taken in order,
       flushes applied
   * - Instruction cache and L2
     - ``dv/tests/top/top_memory.py``
     - Looks up the lines of each fetch request and stalls fetch while one
       is missing, answers probes, raises demand misses and invalidations,
       takes refills, and answers L2 requests with fills, with the checks
       of `Instruction prefetch`_
   * - Backend model
     - ``dv/tests/top/top_backend.py``
     - Walks each fetched block along the true path, sends redirects and
       replays after random delays, commits in order
   * - Register requester
     - ``dv/tests/top/top_apb.py``
     - APB reads and writes that any test can queue, driven by the harness
       in every cycle
   * - Cycle checks
     - ``dv/tests/top/top_bench.py``
     - Pointer tracking, the rules below, the target measurements, and the
       enables, table flushes and counters as the register writes set them
   * - Scoreboard
     - ``dv/tests/top/top_scoreboard.py``
     - The model, ordered by the trace, and the events it expects
   * - Programs
     - ``dv/tests/top/top_program.py``
     - Program format, true-path execution and the random program writer

The backend compares each block with the true path. The block diverges at
the first instruction where the true path leaves it: a taken instruction
before the end offset, a wrong direction or target at the end offset, a
taken instruction at the end offset whose kind or length differs from the
request's ``kind`` or ``rvc``, a predicted-taken end on an instruction
that is not a control-flow instruction, or an end offset inside a 4-byte
instruction. It then sends a
redirect that names that instruction with its true kind, direction, RVC
flag and next PC. When that instruction is not a control-flow
instruction, the redirect has ``CfiNone`` and ``replay`` low. Replays
pick a random instruction of a live entry and set ``empty`` when it is the
first one of the entry, and now and then on a later one. A redirect can
also confirm an instruction that was predicted correctly. The backend
always confirms a 4-byte instruction at offset 14 under a block that is
not taken and ends at offset 15, because it treats that end as one inside
the instruction. Commits carry the conditional mask and the taken
instruction of the entry as it ended.

The following are checked in every cycle:

- Both ready signals are low in reset and during the sweep, and rise
  exactly 514 cycles after the cycle in which ``rst_ni`` rises. No
  request, flush, observation event or table event comes before the
  start.
- s0 fires in every cycle in which two entries are free, or one for the
  first block after a redirect, and no table flush sweep runs, and never
  otherwise. Free entries are counted from the pointers at the start of
  the cycle. Cycles with a redirect or an override are exempt, because
  their s0 block is squashed.
- A ``CMD.FLUSH`` write whose access phase is in cycle *W* starts a sweep
  that ``sweep_busy`` shows from *W* + 2 for exactly 512 cycles, unless
  ``sweep_busy`` is high in *W*, and no sweep runs after the
  initialization otherwise. The redirect and commit ports stay ready.
- s0 reserves the next entry in order. Every block that fired s0 and was
  not squashed writes s3 three cycles later with the same index, and no
  other block does.
- Each s3 record equals the model's prediction for the start PC that the
  previous block, the start or the last redirect gives: the start PC, next
  PC, end offset, taken flag, history bits, and each slot's valid flag,
  offset, kind and direction.
- Each s3 record's observed state equals the model's: the folded
  histories of the six TAGE tables and of the five ITP tables, the path
  history, the return-stack top read in s1 when the stack is not empty
  and the block has it enabled, and which slots took the loop
  prediction. The folds and the path history of the first block after a
  redirect check the history restore.
- In the s1 cycle of the first block after a start or a redirect, the
  return-stack count and top on ``trace`` equal the model's correct-path
  stack. In every other cycle that takes no redirect they equal the
  model's stack after the updates of the cycle.
- In the cycle after each redirect other than the start, the return-stack
  count and top on ``trace`` equal those of a stack that the backend keeps
  from the true path alone, without the model. That stack has 16 entries,
  drops the oldest on overflow and is empty after reset. Every instruction
  up to and including the redirecting one applies its own operation, a
  replayed instruction applies none, and so does every instruction of an
  entry whose block had the return stack disabled. Every case of
  ``test_top.py`` must make at least one such check (``ras_path_checked``).
- In a case that names a label in ``CASE_RETURNS``, no return is
  redirected for a wrong target once the label's block has committed.
- Every count of ``trace.events`` equals the expected count in every
  cycle. ``block``, ``loop_override`` (the slots that took the loop
  prediction), ``ras_underflow`` (a final prediction that popped an
  empty stack in s2) and ``itp_provided`` come in the s3 cycle of every
  block written. ``btb_alloc``, ``tage_alloc``, ``tage_alloc_fail`` (one
  per slot), ``tage_useful_reset``, ``itp_alloc``, ``itp_alloc_fail`` and
  ``itp_useful_reset`` come in the u2 cycle of the commit that raised
  them, and ``loop_alloc`` (one per slot) in its u3 cycle. These come from
  the model. The bench takes the others from the ports: ``redirect[k]`` in
  every cycle that takes a redirect, ``commit`` in every cycle that takes a
  commit, dropped ones included, and ``guess_override`` with every
  ``s2_override``.
- Every request presented, taken or not, is for the next entry in queue
  order and comes from a block past s0. The last request of an entry
  before it is redirected or committed equals the entry's final
  prediction.
- The micro-BTB guess of a block, seen in a request presented before its
  s2, is either the fall-through or the last final block of the same
  start PC written in s3 before the block's s0, by a block with the
  micro-BTB on and not before the start of a sweep since. A block with the
  micro-BTB off guesses the fall-through. A block is overridden only when
  some such guess differs from its final block, and a block whose final
  block is neither of them is always overridden.
- A flush comes in the cycle after each override and each redirect that
  voids its entry or frees a younger one, with the right index, and at no
  other time.
- Each commit gives ``u2`` two cycles and ``u3`` three cycles later with
  its index, and nothing else does, so every entry trains once or is
  flushed.
- Each dropped redirect or commit gives exactly one error event of its
  port with its index in the same cycle.
- The corrected request of a redirect is valid two cycles after it when
  fetch had taken every older request, and two cycles after the freeing
  commit when the redirect had to wait. A corrected block that waits for
  the end of a sweep makes its request in the second cycle after the
  sweep, and its figure is left out of the targets.

The bench applies every ``CTRL`` write from the cycle after its access
phase and gives each block the enables of the cycle in which it fires s0.
An entry trains unless it fired s0 before the start *S* of a sweep and its
u2 comes at or after *S*. The bench keeps every counter as the register
holds it, from the expected events less the dropped transfers, with
``FREEZE`` taken in the cycle of each event and ``CLEAR`` in the cycle of
its write, so that a register test can compare a counter read
with ``Bench.counter_value`` for the read's setup cycle. At the end of a
test the totals of the expected events must equal the model's
``counters()``, and each test prints the totals of every event, from the
model and from the design.

Programs
--------

Directed programs are kept in ``dv/tests/cases``. Each line holds an
optional label and one instruction or directive.

.. list-table::
   :header-rows: 1

   * - Form
     - Meaning
   * - ``.org ADDRESS``, ``.entry LABEL``
     - Byte address of the code below, and the start label
   * - ``.at OFFSET``
     - Fill with 2-byte instructions up to a halfword offset of the chunk
   * - ``.rept COUNT`` ... ``.endr``
     - Repeat the lines between, which must not define labels
   * - ``.stall CYCLES``
     - The next instruction is slow: its entry commits no earlier than
       this many cycles after its first request, and every later entry
       waits behind it
   * - ``alu [N]``, ``c.alu [N]``
     - 4-byte or 2-byte instructions that are not control flow
   * - ``br LABEL PATTERN``, ``c.br LABEL PATTERN``
     - Conditional branch, where the target ``.next`` is the following
       instruction
   * - ``j``, ``c.j``, ``call``
     - Jump and call to a label
   * - ``jr``, ``c.jr``, ``callr``, ``c.callr``, ``c.jalr``
     - Indirect jump (``jr``, ``c.jr``) or indirect call (kind 7) to a
       list of labels, chosen in turn, at random or by ``period=0,1,...``
   * - ``jal RD LABEL``, ``jalr RD RS [LABELS]``
     - Jumps whose kind follows the link registers (``ra``, ``x1``, ``t0``,
       ``x5``) as ``cfi_kind_e`` gives it. A ``jalr`` names labels unless it
       is a return or a pop-then-push.
   * - ``ret``, ``c.ret``, ``poppush``, ``c.poppush``
     - Return and pop-then-push, which take the true return stack

A branch pattern is ``T``, ``N``, ``first`` (taken only the first time),
``random``, ``bias=P``, ``period=TNN...``, ``loop=N`` (taken *N* − 1
times, then not taken), ``exit=N`` (not taken *N* − 1 times, then taken),
or ``corr=A^B`` with ``&``, ``|`` and ``!``, on the last outcomes of the
branches labelled ``A`` and ``B``.

.. list-table::
   :header-rows: 1

   * - Program
     - Content
   * - ``tight_loop``
     - Two blocks that jump to each other
   * - ``nested_loops``
     - Three nested loops with fixed trip counts and a loop over two chunks
   * - ``long_loops``
     - Nested loops whose inner trip count of 90 is longer than T4's
       history
   * - ``loop_noisy``
     - A fixed-count loop whose body holds a random branch
   * - ``recursion``
     - Direct recursion 40 deep and mutual recursion 40 deep
   * - ``return_stack``
     - Calls and returns behind a random branch, a function whose return
       comes 150 blocks after its call, and a coroutine switch
   * - ``triples``
     - Correlated branch triples with XOR, AND and OR
   * - ``periodic``
     - Periodic patterns of lengths 2 to 13
   * - ``fold_zero``
     - One branch repeating ``TTN``, whose history folds to zero at T3's
       tag width but not at its index width
   * - ``alloc_fail``
     - Four branches with one TAGE index whose tags differ in T5 and T6
       only, so that allocations keep failing
   * - ``same_row``
     - A random branch in a one-chunk loop, so that corrected blocks read
       the rows that commits are writing
   * - ``straddle``
     - 4-byte branches, jumps, calls and returns at offset 15
   * - ``line_cross``
     - A ring of ten blocks, each ending with a taken 4-byte jump at the
       last offset of its line's upper chunk
   * - ``alias``
     - Two chunks that share a BTB set and tag, so each sees the other's
       branches
   * - ``return_alias``
     - A call and a plain jump to one function, each at offset 0 of one of
       two chunks that share a BTB set and tag, after four calls from a
       chunk of its own that bring the function into the cache. Each
       block finds the way that the other committed last, with the right
       target and the other kind, and is redirected
       (``redirect_kind_mismatch``)
   * - ``kind_alias``
     - A 4-byte call and a 4-byte ``jal x0`` (a tail call) to one loop
       function, at offset 0 of two chunks that share a BTB set and tag,
       under two levels of 2-byte calls. The stack holds at most three
       entries, so the case also requires that no return after the first
       pass is redirected for a wrong target. It fails on a design that
       lets the aliased block commit without a redirect
   * - ``indirect``
     - Indirect jumps and calls, returns from several call sites and
       coroutine switches
   * - ``two_slots``
     - Chunks with three and four branches, which cut blocks after slot 1
   * - ``buffer_gap``
     - A full BTB set, a stale way invalidated by an alias and held
       commits, so that a push drops an allocation record past an empty
       position of the buffer
   * - ``two_slot_alloc``
     - A loop branch and a random branch in one block, with random
       branches in the loop body, so that commits often find both slots
       mispredicted by TAGE
   * - ``loop_two_alloc``
     - Eight copies of a loop that exits early once, whose commit is held
       so that the next exit reads the loop entry before that commit
       invalidates it, with a slot-1 branch taken for the first time as a
       slot at that exit, so both slots allocate in the loop predictor
   * - ``useful_reset``
     - Three pushers and an owner or a victim in every 77-bit round, on
       blocks that share every TAGE index, with copies of each taken bit
       that cancel in the folds of T1 to T5, so that every victim round
       fails to allocate in T6
   * - ``alloc_fail_two_slots``
     - Three taken pushers, a two-slot pusher and an owner or a victim with
       two conditional slots in every 305-bit round, on blocks that share
       every TAGE index, with copies of each taken bit as in
       ``useful_reset``, so that victim commits fail to allocate for both
       slots
   * - ``itp_dispatch``
     - An interpreter's dispatch jump over four handlers that hold jumps,
       an indirect call and a return but no conditional branch, with an
       opcode sequence whose next opcode follows from the three before it
   * - ``itp_switch``
     - A jump table through ``jalr``, calls through ``jalr`` with either
       link register, and ``jal`` with and without a link
   * - ``itp_calls``
     - Indirect calls of every form, nested and on the wrong path of a
       random branch, whose returns take the return stack
   * - ``itp_fptr``
     - A function pointer that calls one of eight functions at random
   * - ``itp_both_alloc``
     - A fixed-count loop with a random branch in its body and a random
       indirect jump behind the loop branch, so that the exit block's
       commit allocates in TAGE and in the ITP
   * - ``itp_same_row``
     - Random indirect jumps inside one chunk, whose blocks read and write
       few ITP rows
   * - ``itp_useful_reset``
     - Eight dispatchers in a ring, each jumping to one of two handlers at
       random, so that ITP allocations keep failing until the useful-bit
       reset

Random programs are written from a seed. They mix straight code, skips,
if-else, nested loops, correlated triples, leaf calls, recursion up to 40
deep, indirect jumps and calls, coroutine switches, and far code placed on
chunks that alias the main loop in the BTB.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Streams
     - What it adds
   * - ``stream``
     - Random programs 11 to 14, 25 000 cycles each
     - Backpressure with stalls, commit stalls, replays and confirming
       redirects
   * - ``stream`` from random state
     - Random program 25
     - Every variable and memory starts from random values
       (``+verilator+rand+reset+2``)
   * - ``directed``
     - The directed programs
     - Light backpressure, with cover points per program
   * - ``illegal``
     - Random program 21
     - Redirects of entries outside the live range, commits of entries
       that are not the oldest or while no entry is live (in the first
       cycle after the sweep), and a redirect of the entry committed in
       the same cycle
   * - ``queue_full``
     - ``tight_loop``, random program 22, ``recursion`` and ``itp_switch``
     - Commits held until the queue is full, then redirects of the
       youngest entry, including the redirect that waits for a commit, and
       redirects of indirect targets with the queue full
   * - ``back_to_back``
     - Random program 23 and ``itp_fptr``
     - Replays of older entries in the cycle after a redirect, among them
       redirects of indirect targets
   * - ``reset_traffic``
     - Random program 24
     - Three resets in mid-traffic at a random point in the cycle, each
       followed by the start in the first cycle after the sweep
   * - ``targets``
     - ``tight_loop``, random program 26 and ``itp_dispatch``
     - No backpressure, short commit delays, and the target figures with
       the ITP enabled
   * - ``register_port``
     - ``tight_loop``
     - A read, a write and a read-back of ``ID``, ``CTRL``, ``ERR`` and an
       unmapped address under traffic, with the response of the register map
   * - ``enables``
     - Random programs 31 to 33, ``loop_noisy`` and ``return_stack``
     - Each part turned off four times at random points under traffic, once
       for a few cycles, with the windows of the parts overlapping at random
   * - ``table_flush``
     - Random programs 34 and 35, ``nested_loops`` and ``itp_dispatch``
     - A flush with commits flowing through the sweep, flushes with the
       queue full whose commits are held past the sweep and whose
       redirects are held into it, and a second flush written during a
       sweep. On ``itp_dispatch`` indirect blocks are in flight and live
       at the start of the sweep.

A test fails on the first check that fails, on a failed assertion of a
bound checker, when a cover point that it needs was not hit, when no block
was committed, or when no commit comes for 4,000 cycles.

Three cases write ``CTRL`` with ``ITP_EN`` cleared during the sweep after
reset: ``directed`` and ``counters_model`` on ``alloc_fail``, and
``useful_reset``. Their rounds rely on the indirect jump that picks the
next victim taking the BTB's last target, so that it mispredicts. With the
ITP on, the ITP learns that jump, the allocations of ``alloc_fail`` no
longer fail, and the useful-counter reset of ``useful_reset`` comes with
no redirect near it.

Memory reads, slot counts and the useful-counter reset
------------------------------------------------------

These tests run from ``dv/tests/test_top_review.py`` on the build of
``test_top.py``::

    python3 -m pytest -n 2 dv/tests/test_top_review.py

The wrapper brings in ``dv/tb/dbp_tb_ram_reads.sv``, which is bound into
every ``dbp_ram_1r1w``. When the simulator is given
``+ram_read_log=FILE``, each memory lists itself in the file, with its
depth and width, and appends a line for every read with the time of the
clock edge that takes it. The tests find the BTB ways, the bimodal base,
the TAGE tables and the ITP tables by the unit instance in each memory's
path, and give each read to the cycle that the edge closes.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - What it checks
   * - ``read_gating``
     - Random program 41, 12,000 cycles
     - Fetch is held off twice for 1,500 cycles, so that the queue fills
       and nothing commits. Every prediction memory is read in exactly
       the cycles in which s0 has room, counted from the pointers at the
       start of the cycle, cycles whose block a redirect or an override
       squashes included. No memory is read while the queue is full,
       during a sweep or before the start.
   * - ``tage_off_reads``
     - Random program 42, 12,000 cycles
     - ``CTRL.TAGE_EN`` is cleared over the register port for a stretch
       that holds a full queue. The TAGE memories are read in no cycle
       with TAGE off, and otherwise as in ``read_gating``.
   * - ``itp_off_reads``
     - ``itp_switch``, 12,000 cycles
     - ``CTRL.ITP_EN`` is cleared for a stretch that holds a full queue and
       for one cycle. The ITP memories are read in no cycle with the ITP
       off, and otherwise as in ``read_gating``.
   * - ``slot_events``
     - ``two_slot_alloc`` and ``loop_two_alloc``
     - Commits whose ``tage_alloc`` or ``loop_alloc`` count is 2, which
       the bench compares cycle by cycle. At the end the test reads
       ``TAGE_ALLOCS``, ``TAGE_ALLOC_FAILS``, ``USEFUL_RESETS`` and
       ``LOOP_ALLOCS`` and compares them with ``Bench.counter_value``.
   * - ``useful_reset``
     - ``useful_reset``, at most 60,000 cycles
     - Runs to the first useful-counter reset and 1,500 cycles past it,
       with every prediction checked as usual, then reads the same
       counters. The reset must come with 8 or more entries live and a
       redirect within 16 cycles.

The copies in ``useful_reset`` do not cancel at T6's tag width of 13
bits, so each position of a round has its own T6 tag. The owner and the
victim run in the same position of their rounds, so they read one T6 row
with tags that differ only in PC bit 30. The reset comes after about
48,000 cycles, because each failed allocation needs a victim round of 77
history bits. With ``-n 2`` the five cases take about a minute and a
half, of which ``useful_reset`` takes about 45 seconds.

Requests that meet
------------------

These tests run from ``dv/tests/test_top_meet.py`` on the build of
``test_top.py``::

    python3 -m pytest -n 2 dv/tests/test_top_meet.py

They drive the requests that meet on one entry, row or port, as listed
in :doc:`interface` (Requests that meet, Redirect and Table flush), and
the bench checks every outcome as in the other tests.
Where chance alone would seldom line two requests up, the harness moves a
planned redirect or commit by a few cycles, or adds a legal one, and it
counts every meeting as a cover point.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - What it drives
   * - ``meetings``
     - Random programs 51 and 54, 15,000 cycles each
     - Redirects in the cycle of an s2 override, fetch requests taken in
       the cycle of a flush, and commits of one row in consecutive cycles.
       After half of the commits of a mispredicted conditional branch, a
       confirming redirect of a younger entry is planned for the next
       cycle, so that its restore meets the commit's u2 (return-stack
       positions of the committed entry and loop allocations).
   * - ``last_entry``
     - ``tight_loop``, 10,000 cycles
     - A full queue as in ``queue_full``. Half of the redirects of the
       block that took the last entry come with the oldest entry's commit,
       so the corrected block fires in the next cycle, and the others wait
       for a commit.
   * - ``flush_edges``
     - Random program 53, 12,000 cycles
     - Table flushes whose sweep starts next to a redirect (two cycles and
       one cycle after it, in its cycle and one cycle before it) or a
       commit (u2 in the last cycle before the sweep, so that u3 meets its
       first cycle, and u2 in the first cycle). Flushes are also written
       twice during the initialization sweep, in the last cycle of a flush
       sweep, in the first cycle after one, and in the first ready cycle
       after a reset, where the flush meets the start.
   * - ``itp_rows``
     - ``itp_same_row``, 12,000 cycles
     - Short commit delays and early redirects, so that commits write one
       ITP row in consecutive cycles (one of them over an entry that the
       commit before allocated) and corrected blocks read ITP rows in the
       cycle of their write or the cycle after.

Indirect target predictor
-------------------------

These tests run from ``dv/tests/test_top_itp.py`` on the build of
``test_top.py``::

    python3 -m pytest -n 4 dv/tests/test_top_itp.py

Beside the usual checks, the harness checks the allocation decision of
every commit that trains the ITP on the design's events: exactly one of
``itp_alloc`` and ``itp_alloc_fail`` in its u2 cycle when its predicted
target was wrong and its provider was not T5, and neither otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - What it checks
   * - ``dispatch_path``
     - ``itp_dispatch``, 16,000 cycles
     - In the second half of the run at most 10% of the dispatch targets
       are mispredicted, over at least 300 dispatches. A predictor blind to
       the path can be right at best as often as the commonest opcode, 5
       in 12.
   * - ``indirect_kinds``
     - ``itp_switch``, 12,000 cycles
     - Redirects and slots of kinds 3 and 7, targets that the ITP gives
       for both, and ``REDIRECTS[3]``, ``REDIRECTS[7]``, ``COMMITS`` and
       the ITP counters read over APB against the bench
   * - ``weak_provider``
     - ``itp_fptr``, 12,000 cycles
     - Commits whose provider has confidence 0 and an alternate with
       another target, where the alternate's target was right and where
       it was wrong
   * - ``longest_miss``
     - ``itp_fptr``, 12,000 cycles
     - At least 200 commits whose target T5 mispredicted, none with an
       allocation event, and the ITP counters
   * - ``own_lfsr``
     - ``itp_both_alloc``, 24,000 cycles
     - ITP allocations with TAGE off for the middle third, commits that
       allocate in both predictors, allocations in the second candidate,
       and TAGE allocations after TAGE is on again
   * - ``itp_enable``
     - ``itp_switch`` and ``itp_calls``, 16,000 cycles each
     - ``CTRL.ITP_EN`` cleared under traffic for long stretches and for a
       few cycles, with blocks of both settings in flight across a redirect
   * - ``useful_reset``
     - ``itp_useful_reset``, at most 90,000 cycles
     - Runs to the first ITP useful-bit reset and 1,500 cycles past it,
       which must come with 8 or more entries live and a redirect within
       16 cycles, then reads the ITP counters

Instruction prefetch
--------------------

Every top-level simulation drives the seven prefetch ports of ``dbp_top``
from a model of the instruction cache and a model of the L2
(``dv/tests/top/top_memory.py``), and ``dbp_mem_port_checker`` watches
those ports in every cycle. The cache model answers probes, presents the
demand misses of fetch, takes refills and raises invalidations. The L2
model takes requests and returns each line as two beats after a random
latency. In the prefetch cases a scoreboard also runs the model of the
miss queue beside the design and compares the ports with it in every
cycle.

Cache and L2 models
~~~~~~~~~~~~~~~~~~~

The cache model holds tags with tree pseudo-LRU replacement, and a virtual
line translates to the physical line of the same number. When fetch takes
a request, the model looks up the request's line, and also the next line
when the block ends at offset 15 of the upper chunk on a 4-byte
instruction. A line that misses is queued for a demand miss, and fetch
holds its ready low until every line it missed on has been installed. The
cache presents one demand miss at a time, in the order of the misses, and
skips a line that has been installed meanwhile, is outstanding or is
mid-way on the refill port. It answers a probe two cycles after taking it,
from its tags as they stood in that cycle. It installs a line in the cycle
it takes the last beat, unless either beat carries the error flag, and
clears its tags in the cycle its invalidation is taken. A demand refill
with an error counts as an access fault, and fetch goes on.

The L2 model takes a request when its random ready is high and gives the
line a latency drawn from the setting. When no line is under way, it
starts the due line with the earliest due cycle, so lines of different IDs
come back in any order, and it sends the second beat right after the
first, with a gap in the valid now and then. Each beat's data holds its
physical line in bits 49:0, its beat number in bit 50 and the cycle in
which the L2 took the request in bits 82:51, and the bits above hold a
hash of all three. The cache decodes every beat it takes, so a beat of
another line or another request, or a corrupted beat, fails the test.

.. list-table:: Settings of the cache and L2 models (``MemoryKnobs``)
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - ``sets``, ``ways``
     - 64, 8
     - Tags of the cache, 32 KiB of 64-byte lines
   * - ``probe_ready_rate``
     - 0.8
     - Chance that the cache takes a probe in a cycle
   * - ``refill_ready_rate``
     - 0.85
     - Chance that the cache takes a refill beat in a cycle
   * - ``l2_ready_rate``
     - 0.8
     - Chance that the L2 takes a request in a cycle
   * - ``latency``
     - 20 to 40
     - Cycles from the request taken to the first cycle in which its line
       may start
   * - ``line_gap_rate``
     - 0.2
     - Chance that no line starts in a cycle in which one is due
   * - ``beat_gap_rate``
     - 0.1
     - Chance that the valid drops between the two beats of a line
   * - ``error_rate``
     - 0
     - Chance that a line carries the error flag on one of its beats
   * - ``inval_rate``
     - 0
     - Chance that the cache raises an invalidation in a cycle
   * - ``untranslated_pages``
     - none
     - Pages of 64 lines whose probes answer "no translation"
   * - ``watchdog``
     - 3,000
     - Cycles that a demand miss may be presented, or outstanding, before
       the test fails
   * - ``fetch_stall``
     - on
     - Fetch waits for its misses (off in the five ``CASE_MEMORY`` cases)

The ordinary top-level tests use the defaults. The prefetch cases use a
cache of eight lines (4 sets of 2 ways), so that fetch keeps missing and
the scan has work, and change the other settings between phases.

The models keep the rules for the instruction cache and the L2 in
:doc:`interface`. The cache withdraws a waiting demand miss once beat 0
of its line has been taken on the refill port and presents it again later
if it still lacks the line, so it never presents a miss in the cycle in
which it takes that line's last beat. In the prefetch cases the harness
also withdraws a waiting miss in a cycle in which the last beat of its
line is presented, and takes the beat. Both models drop everything in
flight when reset is asserted. On request the L2 sends a fault beat (one
with an ID that has nothing outstanding, or a second last beat), and it
takes no request while one waits, so that the fault's ID is not reused
under it.

.. list-table:: Failures raised by the cache and L2 models
   :header-rows: 1

   * - Check
     - The test fails when
   * - Demand misses
     - A second demand miss for a line is taken while one is outstanding.
       A demand miss is presented without being taken, or is outstanding
       without its refill, for longer than the watchdog. At the end of the
       test a demand miss was never taken or never answered.
   * - Refill beats
     - A held beat is withdrawn or changes, other than a beat 0 after an
       invalidation was valid, a beat whose line takes a demand merge in
       that cycle, and a demand flag that rises. A beat 0 is presented in
       the cycle after an invalidation was valid.
   * - Refilled lines
     - The beats of a line come out of order, with a wrong ``last`` flag,
       around a beat of another line or from two L2 reads. The data is not
       what the L2 sent for that line and beat. A line that the cache holds
       is refilled. A line read for a request taken at or before the last
       invalidation is installed.
   * - Demand flag
     - The last beat of a line is taken while a demand miss for it is
       presented. A demand refill answers no outstanding miss, or a line
       whose demand miss is outstanding ends without the demand flag.
   * - Invalidation
     - It is taken while a line is mid-way on the refill port or a beat is
       presented.
   * - L2 requests
     - A request drops or changes before it is taken, or names an ID
       whose line the L2 still owes.
   * - Reset
     - A valid or ready that the block drives on these ports is high
       during reset.

The models also give the bench the events that the ports show, which it
compares with ``trace.events`` in the cycle of the transfer:
``PF_PROBES``, ``PF_PRESENT`` and ``PF_NO_XLATE`` from the probe port,
``DEMAND_MISSES`` and ``PF_ISSUED`` from the transfers that raise them,
``FILL_ERRORS`` at the last beat of a line with an error, and
``FILL_PROTOCOL_ERRORS`` at each fault beat. ``PF_FLUSHED``,
``DEMAND_LATE`` and ``STALE_DROPS`` depend on the state of the queue, so
outside the prefetch cases the bench takes them as the design shows them.
At the end of every test the harness stops new demand misses, lets the
models go idle for up to 1,500 cycles and fails if a demand miss was never
taken or never answered.

Port checker
~~~~~~~~~~~~

``dv/checkers/dbp_mem_port_checker.sv`` is bound into ``dbp_top`` in
every build from ``dv/sim.f``, so it runs in every top-level test. It
checks the rules of the cache and the L2 where the models could break
them, and the block's own port rules that need no state of the queue.
Apart from ``a_quiet_in_reset``, its assertions are off during reset.
``dbp_pf_checker`` and
``dbp_mq_checker`` hold the assertions of the two units and are bound in
the same builds. Among them, ``dbp_pf_checker`` requires that the scan
loads only with ``PF_EN`` set and its pointer inside the window, that each
load steps the pointer by exactly one entry, clamped as the scan's first
step says (``a_ptr_step``), and that the pointer holds without a load
(``a_ptr_hold``). ``dbp_mq_checker`` requires one-hot merge, free and issue
picks (``a_merge_hit_one``, ``a_free_pick_one``, ``a_issue_pick_one``),
exactly one order bit between any two live entries (``a_age_order``), that
the request register loads the oldest eligible entry with demand entries
first, judged from its own record of the order in which entries opened
(``a_issue_load``, ``a_issue_oldest``), and that a line without error
retires for exactly two cycles unless an invalidation ends it, while an
error line frees at once (``a_retire_start``, ``a_retire_hold``,
``a_retire_end``). Each of these was seen to fire on a fault planted in a
copy of the unit.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_probe_rsp_latency``, ``a_probe_rsp_outcome``
     - A probe response comes two cycles after each probe taken and at no
       other time, and never with outcome 3
   * - ``a_miss_held``
     - A demand miss not taken stays valid with its line, unless it is
       withdrawn while its line is mid-way on the refill port
   * - ``a_miss_meets_install``
     - No demand miss for a line is valid in the cycle in which the line's
       last beat is taken
   * - ``a_miss_once``, ``a_miss_room``
     - No second demand miss for a line is taken while one is
       outstanding, and no more than 16 are outstanding
   * - ``a_answer_pending``
     - A last beat with the demand flag answers an outstanding demand miss
   * - ``a_miss_not_in_probe_cycle``
     - The demand miss ready is low in every cycle with a probe response
   * - ``a_inval_held``, ``a_inval_ready``
     - An invalidation stays valid until taken. From the fourth cycle after
       reset its ready is high exactly when no line is mid-way on the
       refill port and no beat is presented.
   * - ``a_fill_back_to_back``
     - No beat of another ID comes between the two beats of a line, and
       the second has ``last`` set
   * - ``a_fill_ready_room``
     - The fill ready is high exactly when the skid buffer, counted from
       the beats taken and passed on, has room. The count holds only until
       the first invalidation, because stale beats then leave unseen.
   * - ``a_req_held``, ``a_req_id_free``
     - An L2 request stays valid and unchanged until it is taken, and never
       names an ID whose line is outstanding
   * - ``a_refill_beat_order``
     - Refill beats alternate between beat 0 and beat 1 of one line, with
       ``last`` on beat 1 only
   * - ``a_refill_held``, ``a_refill_stable``
     - A presented beat stays until taken and does not change, except a
       beat 0 after an invalidation was valid, a beat whose line takes a
       demand miss in that cycle, and a demand flag that rises
   * - ``a_refill_after_inval``
     - No beat 0 is presented in the cycle after an invalidation was valid
   * - ``a_quiet_in_reset``
     - The probe, L2 request and refill valids and the three readys are low
       during reset

The checker also holds four cover properties: a demand miss that waits, a
line on the fill channel that follows another at once, a refill beat
withdrawn, and an invalidation that waits.

Prefetch model and scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/prefetch.py`` holds the model of the miss queue
(``MissQueue``) and the rules of the scan (``ScanChecker``), written from
:doc:`interface` like the rest of the model. ``MissQueue`` is a cycle
model. ``outputs`` gives the ports of a cycle from its registered state,
and ``step`` applies the transfers of the cycle and returns what the queue
did, with its events. It raises ``PrefetchError`` when the stimulus leaves
it no legal next state: a probe response that is missing or not expected,
a new line that finds no free entry, or a line live in two entries that
are not stale.

The scoreboard (``PrefetchScoreboard`` in ``dv/tests/top/top_prefetch.py``)
runs in the prefetch cases. From the cycle in which the block leaves reset
it steps the model on the inputs as driven, the probe taken with its FTQ
index (``trace_pf_probe_idx_o``) and the redirect release
(``trace_release_*``), and in every cycle it compares the design with the
model's prediction of:

- the demand miss ready, the fill ready and the invalidation ready,
- the L2 request, with its line, ID and prefetch hint,
- the refill beat, with its line, beat number, data, ``last``, ``error``
  and ``demand``,
- the ten prefetch and miss-queue events on ``trace.events``, which the
  bench then counts for counters 24 to 33.

Before the block leaves reset the six outputs of these ports must be low.
At the end of a case the harness clears ``PF_EN``, stops new demand
misses, waits for the queue to empty and reads counters 24 to 33, which
must equal the model's totals of the read's setup cycle.

The scan is checked for legality, and the cycle of each probe is not
predicted. Every probe presented must:

- come with ``PF_EN`` set, as the bench applies each ``CTRL`` write from
  the cycle after its access phase,
- come while the model grants room,
- name an entry inside the scan window given by ``trace_fetch_ptr_o`` and
  ``trace_final_ptr_o``,
- carry a line of that entry, from the reference model's final prediction
  of the entry (line A, or line B when the block is taken at offset 15 of
  the upper chunk on a 4-byte instruction),
- carry a line that is not among the last 8 lines probed, a list that is
  emptied when an invalidation is taken.

A probe taken must also keep the scan order. It names an entry younger
than that of the last probe taken, or it is line B of the same entry after
line A. The order starts afresh after a redirect release, when the final
pointer moves back, and when the last probe's entry leaves the window. A
demand miss may wait at most three cycles for probe responses. On a
failure the scoreboard prints the stimulus of the last six cycles and the
model's entries, write stage, request register and skid buffer.

Prefetch cases
~~~~~~~~~~~~~~

These tests run from ``dv/tests/test_top_prefetch.py`` on the build of
``test_top.py``::

    python3 -m pytest -n 4 dv/tests/test_top_prefetch.py

Every case uses the cache of eight lines. Most of them steer the models
from the state of the queue model: between phases the harness changes the
settings, and within a phase it can present a demand miss, an
invalidation, a probe outcome or a refill ready in a chosen cycle. A phase
fails the case when it does not reach its cover points within the case's
cycle limit. ``random_traffic`` and ``backpressure`` run their streams for
12,000 and 10,000 cycles without steering.

.. list-table::
   :header-rows: 1

   * - Test
     - Stream
     - What it reaches
   * - ``random_traffic``
     - Random program 51 and ``straddle``
     - Fetch misses and prefetches at the default rates, lines filled out
       of order, backpressure on the refill port and the L2 request, then
       300 counter reads back to back under traffic
   * - ``demand_meets_prefetch``
     - Random program 52
     - Demand misses that merge into a prefetch of their line in the write
       stage, waiting, issued (counted in ``DEMAND_LATE``), with one beat
       taken and with both, and one that opens beside a stale prefetch
   * - ``probe_races_install``
     - Random program 53
     - Probe results that meet a ``RETIRING`` and a ``FILLED`` entry of
       their line and are dropped, with probes and refills always taken
   * - ``invalidation``
     - Random program 54
     - Invalidations that free waiting prefetches, make issued lines, the
       request register and buffered beats stale, withdraw a beat 0, wait
       for a line mid-way on the refill port, come while a demand miss
       waits with ready low, keep a waiting demand line, and send a stale
       demand line again
   * - ``pointers``
     - Random program 55, replays
     - A redirect that moves the final pointer behind the scan, then a
       32 KiB cache and a probe ready of 2%, so that fetch passes an entry
       whose probe was presented and not taken
   * - ``full_queue``
     - Random program 56
     - The L2 stops taking requests while demand misses for lines outside
       the program fill the queue: no room with probes in flight, a demand
       miss that waits for an entry, and later one that waits for probe
       responses
   * - ``fill_errors``
     - Random program 57
     - Errors on 15% of the lines, on demand and on prefetch lines
   * - ``protocol_errors``
     - Random program 58
     - Fill beats with an ID that has nothing outstanding and after a last
       beat, ``ERR.FILL`` set with the first ID, and cleared by its write
       with ``FILL_ID`` kept
   * - ``reset_traffic``
     - Random program 59
     - Three resets with lines in flight to the L2, each followed by a
       demand miss in the first cycle after the release
   * - ``pf_enable``
     - Random program 60
     - ``PF_EN`` cleared six times with a probe in flight, for 1 to 300
       cycles, and set again
   * - ``backpressure``
     - Random program 61
     - Refill ready 25%, L2 ready 20%, probe ready 50% and gaps between
       beats 40%, with the skid buffer full
   * - ``review_p1``
     - Random program 62
     - Invalidations with a demand line waiting and with one issued, which
       is requested again (review row P1)
   * - ``review_p2``
     - Random program 63
     - Both beats of a prefetched line held in the skid buffer when an
       invalidation is taken, and then dropped (review row P2)
   * - ``review_p3``
     - Random program 64, replays
     - A demand miss for the line that a probe result opens in the write
       stage, and one for a waiting prefetch in the cycle in which its
       redirect release would free it (review row P3)
   * - ``review_p4``
     - Random program 65
     - Two resets with two or more lines issued, after which new requests
       reuse the IDs (review row P4)
   * - ``review_p5``
     - Random program 66
     - Demand misses that wait for probe responses, with the longest wait
       printed (review row P5)
   * - ``murphi_stale_merge``
     - Random program 67
     - A demand miss and an invalidation in one cycle on an issued
       prefetch, then a missing probe response for the line, which meets
       the merge in the write stage and is dropped
   * - ``murphi_reissue_error``
     - Random program 68
     - A demand line made stale while its fill carries an error, requested
       again, whose clean fill opens a retiring window that drops a probe
       answered missing in the install cycle
   * - ``murphi_miss_withdrawn``
     - Random program 69
     - A demand miss raised for a prefetch line whose beats wait in the
       skid buffer while probe responses are due, which the cache
       withdraws to take the last beat
   * - ``line_cross``
     - ``line_cross``
     - Blocks that end with a taken 4-byte jump across the end of their
       line, so that the scan probes the next line too, then
       invalidations
   * - ``no_translation``
     - Random program 70
     - Probes answered without translation while the cache model takes
       the main page's translation away, then every other page's, with
       ``PF_NO_XLATE`` against the model
   * - ``protocol_unasked``
     - Random program 71
     - Lines whose beats arrive for the ID that still waits on the L2
       request channel, dropped as protocol errors, with ``ERR.FILL``
       holding the first ID
   * - ``mixed_traffic``
     - Random program 72
     - Demand misses, prefetches and fills out of order, an invalidation
       with a prefetch out at the L2 and one with prefetches waiting, then
       random invalidations and the counters read under traffic, within
       3,000 cycles in all (also the netlist run of ``make gate-test``)

``protocol_errors`` and ``protocol_unasked`` run with
``+dbp_l2_protocol_errors``, which turns off
the L2 rules of ``dbp_mq_checker`` for the beats that break them on
purpose. ``pointers`` and ``review_p3`` replay 2% of the blocks, so that
redirects move the final pointer back often.

Unit testbenches
~~~~~~~~~~~~~~~~

The miss queue and the prefetch scan each have a testbench of their own,
which drives the unit's ports and predicts every output in every cycle.
Both start from random initial values (``+verilator+rand+reset+2``) with
the unit's bound checker. Run them with::

    python3 -m pytest -n 4 dv/tests/test_mq_unit.py dv/tests/test_pf_unit.py

``test_mq_unit.py`` builds ``dbp_mq`` with ``dbp_mq_checker`` in
``build/vmq`` and runs the 22 tests of ``dv/tests/mq/mq_tests.py`` on seed
3301. The bench stands in for the scan (probes taken with room and
answered two cycles later, with the in-flight and due counts), the cache
(tags, demand misses, refill ready and invalidations) and the L2 (3 to 12
cycles of latency by default, lines in any order, errors and fault
beats). Its cycle reference (``dv/tests/mq/mq_model.py``), written apart
from the top-level model, gives every output, event and fill error report
of each cycle, and the bench compares them all. It also checks end to end
that no line has two live L2 requests, that every refill carries the data
of its own line's request made after the last invalidation, that no line
the cache holds is refilled and that every demand refill answers a waiting
miss. During reset it drives random requests, which must all be refused.

.. list-table::
   :header-rows: 1

   * - Tests
     - What they reach
   * - ``test_merge_waiting``, ``test_merge_issued``,
       ``test_merge_filling``
     - A demand miss that merges into a prefetch that waits, is issued
       (counted late) or has one or both beats taken
   * - ``test_merge_retiring``, ``test_merge_stale``
     - A demand miss that opens a new entry beside a retiring or a stale
       entry of its line
   * - ``test_probe_race``
     - A probe taken up to the install cycle reports the line missing, and
       the line is dropped
   * - ``test_inval_waiting``, ``test_inval_skid``,
       ``test_inval_mid_line``, ``test_inval_demand``
     - Invalidations that free waiting prefetches and keep a waiting demand
       line, drop buffered beats and withdraw a waiting beat 0, wait for the
       line on the refill port, and make an issued demand line go out again
   * - ``test_redirect_release``
     - A release frees the waiting prefetches of its range and keeps
       demand entries and merges
   * - ``test_full_queue``
     - Demand misses take every entry and then wait, while prefetches
       leave two free
   * - ``test_out_of_order_fills``, ``test_fill_errors``,
       ``test_protocol_errors``
     - Lines in any order, errors on demand and prefetch lines, and beats
       with an unknown ID or out of order, which are taken, dropped,
       counted and reported
   * - ``test_backpressure``, ``test_reset_mid_traffic``, ``test_random``
     - Long stalls on the refill port and the L2, eight resets in
       mid-traffic each followed by a demand miss in the first cycle, and
       random traffic of every kind, which must raise late demand misses,
       stale drops, redirect frees, fill errors and prefetch requests
   * - ``test_probe_meets_stale_merge``, ``test_reissue_clears_error``,
       ``test_miss_withdrawn``
     - The three counterexamples of the protocol models
   * - ``test_merge_holds_refill``
     - A presented last beat steps aside in the cycle of a merge and comes
       back with the demand flag

``test_pf_unit.py`` builds ``dbp_pf`` with ``dbp_pf_checker`` in
``build/pf`` and runs the 13 tests of ``dv/tests/pf/pf_tests.py`` on seed
3181. The bench holds 64 FTQ entries with the fetch and final pointers,
registers the entry named on the read port as the FTQ does, and answers
each probe taken two cycles later from a set of tags. Its cycle model
(``dv/tests/pf/pf_model.py``) follows the four steps of the scan in
:doc:`interface` and gives the probe valid, line and FTQ index, the read
index of each load, the in-flight count, the due flag, the line passed to
the queue and the three scan events. Unlike the top level, this bench
predicts the cycle of every probe.

.. list-table::
   :header-rows: 1

   * - Tests
     - What they reach
   * - ``test_in_order_scan``
     - Final entries probed in order, one per cycle, from the cycle after
       their read
   * - ``test_filter``
     - A line among the last 8 probed is skipped until an invalidation
       empties the filter
   * - ``test_next_line``
     - Line B of a block taken on a 4-byte instruction at offset 15 of the
       upper chunk
   * - ``test_fetch_passes``, ``test_redirect_back``, ``test_full_window``
     - The pointer jumps to fetch when fetch passes it, moves back to the
       final pointer after a redirect, and stays at the end of a window of
       64 entries
   * - ``test_pf_en_clear``, ``test_room_low``, ``test_demand_wait``
     - No probe with ``PF_EN`` clear, while the pointer still follows
       fetch, none without room, and none in the cycle after a demand miss
       waited
   * - ``test_inflight``, ``test_responses``
     - The in-flight count and due flag, and the three outcomes of a
       response
   * - ``test_reset_mid_traffic``, ``test_random``
     - Resets that drop the probes in flight and start the scan again at
       entry 0, and random queue traffic, redirects, stalls,
       invalidations and enable changes

Model tests
~~~~~~~~~~~

These need no simulator::

    python3 -m pytest dv/tests/test_model_prefetch.py dv/tests/test_memory_models.py

``test_model_prefetch.py`` (24 tests) runs the miss queue model cycle by
cycle through cases worked by hand from :doc:`interface`: the lines of a
block and the window's wrap, the cycle of the first L2 request, the
retiring window, the compare and write stages, the issue order, the
budget, redirect releases, invalidations and reissue, the skid buffer,
fill and protocol errors, and the rules of ``ScanChecker``.

``test_memory_models.py`` (17 tests) checks the cache and L2 models. It
runs them for 20,000 cycles against a small stand-in for the miss queue,
with errors and invalidations, and then plants three faults in the
stand-in (an invalidation ignored, a lost reissue and a request changed
before it is taken), each of which the models must catch. It also checks
the fill data, the pseudo-LRU victim, the probe timing, line crossings,
single refill beats, error lines, the withdrawal of a miss, the watchdog,
and the L2's beats, ID reuse, reset and fault beats.

Protocol models
~~~~~~~~~~~~~~~

The ordering and replay rules of the miss queue are also model-checked in
Murphi. ``make model`` runs the two models of ``dv/protocol`` with
``rumur`` (Debian package ``rumur``) outside CI, and
``dv/protocol/README.rst`` gives their sizes, properties, results and what
they leave out. Each rule that came from a counterexample is stated in
:doc:`interface` and has a test at both levels: ``murphi_stale_merge``,
``murphi_reissue_error`` and ``murphi_miss_withdrawn`` at the top level,
and ``test_probe_meets_stale_merge``, ``test_reissue_clears_error`` and
``test_miss_withdrawn`` in the miss queue's testbench.

Cases from long runs
--------------------

``dv/tests/test_top_soak.py`` keeps short cases of failures that runs on
new seeds found, each with its program, seeds and random initial state.

.. list-table::
   :header-rows: 1

   * - Case
     - What it keeps
   * - ``reset_traffic-random1056-20060-randinit4009``,
       ``reset_first_access-random1100-20129-randinit4012``
     - Random initial states whose reset input starts low. The harness
       now raises the reset input and lowers it again before the first
       clock edge, so that the asynchronous reset has an edge to act on.
       Without it, ``a_folds_match_history`` fired on the first edge.
   * - ``stream-random1201-20201-randinit4101``
     - A random initial state whose clock input starts high. The
       simulator then gave a clock edge at time zero, before any input was
       driven, and ``a_reset_drops_transfer`` of the register checker fired
       there with no history for ``$past``. The testbench top now holds the
       design's clock low until the first falling edge of its clock input.

Register tests
--------------

The register tests in ``dv/tests/top/top_regs.py`` run on the same
testbench, with an APB requester (``dv/tests/top/top_apb.py``) that queues
reads and writes and runs each in one setup and one access cycle. A
register model in the test follows :doc:`interface` cycle by cycle. It
answers every read from the state of the setup cycle and applies every
write at the end of the access cycle, and every read and every
``apb_pslverr_o`` is compared with it. The model sees the counters whose
events show at the ports (``BLOCKS`` from the s3 writes, ``REDIRECTS[k]``,
``COMMITS`` and the two error counters from the transfers that the bench
takes or drops), applies ``FREEZE`` and ``CLEAR``, and takes the other
counters from the bench, which counts them from the events that it checks
against the reference model. Where both count a counter, they must agree.
Before the start every counter is known to be zero. ``apb_pready_o`` is
checked in every cycle: low from the cycle in which ``rst_ni`` falls to the
cycle after the one in which it rises, and high in every other cycle, and
``apb_prdata_o`` must be zero in every cycle that is not the access phase
of a read.

Run them with::

    python3 -m pytest -n 2 dv/tests/test_top_regs.py

The same file also compares the offsets, fields, reset values and counter
numbers of ``include/dbp_regs.h`` with the register map of the tests,
evaluates ``DBP_CNT_REDIRECTS`` for every kind with the C compiler (kind 7
must give counter 19), and checks that the reference model numbers its
counters as the map does, all without a simulator.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - What it checks
   * - ``register_reset``
     - Every register read from the first cycle out of reset, the start
       held back for a few cycles, then traffic
     - Every reset value, ``STATUS.BUSY`` in the last cycles of the sweep
       and in the first ready cycle, ``STATUS.RUNNING`` before, in and
       after the cycle of the start
   * - ``register_access``
     - All ones written to every read-only register, CTRL written with
       walking ones and random values, ERR and CMD written with every
       field, then traffic with reads
     - Read-only writes ignored without error, reserved bits zero, CMD
       reading zero, the index fields of ERR read-only, ``CLEAR``
   * - ``register_decode``
     - A read of all 4,096 byte addresses, then all ones written to every
       unmapped or unaligned one
     - ``apb_pslverr_o`` and zero data exactly where the address is not
       mapped or not aligned, and no register changed by a refused write
   * - ``error_capture``
     - Dropped commits before the start, then dropped redirects and
       commits injected in chosen cycles with the backend held, then at
       random under traffic with random ERR writes
     - Each bit set in the cycle after its error and not before, the first
       index kept, and an error in the cycle before, of and after its
       clearing write, on each port and on both at once
   * - ``counter_control``
     - Traffic with ``CNT_LO`` and ``CNT_HI`` pairs, ``FREEZE`` turned on
       and off and ``CLEAR`` written at random
     - Every counter read against the model of the setup cycle, events in
       the cycle of a ``FREEZE`` change or ``CLEAR`` counted or lost as
       specified
   * - ``counters_model``
     - Random program 34, ``alloc_fail`` and ``itp_switch``, with dropped
       redirects and commits and a dropped commit in the first ready
       cycle, then the backend held until nothing moves
     - All 34 counters, both halves, against the reference model's counts
       and, for counters 24 to 33, the counts of the cache and L2 models,
       with the loop, return-stack, failed-allocation or ITP counters
       (``REDIRECTS[7]`` among them) required to count
   * - ``flush_status``
     - Three table flushes under traffic, each with a second flush written
       during its sweep
     - ``STATUS.BUSY`` on both sides of the first and last sweep cycle

A test reports every register check that fails, with its cycle, and fails
at the end. ``error_capture`` needs an error in the cycle of a clearing
write, and ``counter_control`` needs an event in the cycle of a ``FREEZE``
change and of a ``CLEAR``.

Reset tests
-----------

The reset tests in ``dv/tests/top/top_reset.py`` assert reset at a random
point of a cycle, hold it for up to four cycles and release it. The bench
drops the state of its fetch unit and backend models when reset is
asserted. After every release the test makes an access on each port in the
first cycle that it can be taken:

- an APB read set up in the second cycle after ``rst_ni`` rises, followed
  by a read of every register, which must hold its reset value,
- the start redirect and an illegal commit together in the first ready
  cycle, 514 cycles after the release, where the commit must be dropped and
  recorded in ``ERR`` and ``COMMIT_ERRORS``,
- the first fetch request, taken in the cycle in which it becomes valid,
  two cycles after the start.

.. list-table::
   :header-rows: 1

   * - Test
     - Resets
   * - ``reset_first_access``
     - Four resets in mid-traffic, with ``FREEZE`` set beforehand and, in
       every second one, an APB write in its access phase
   * - ``reset_in_sweep``
     - A reset in the middle of the sweep with CTRL cleared, one before the
       start with the enables off and an error recorded, and one with the
       first blocks after the start in flight

The bench checks in every cycle of reset and of the sweep that no request,
flush or table event is valid and that both ready signals are low. The
tests also drive the ports that are not ready: the start redirect is valid
through the whole sweep, commits are driven in its last four cycles and
must raise no error, and in every second reset an APB read is set up while
reset is asserted and must not complete before it is dropped.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
     - Pass
   * - One block per cycle while the queue has room
     - s0 in every cycle with room, checked in every test
     - No idle cycle with room
   * - No bubble after a micro-BTB taken hit
     - Cycles between the s0 of a taken block that was not overridden and
       the s0 of its successor
     - Largest gap 0
   * - At most two bubbles after an override
     - The same gap for an overridden block
     - Largest gap 2 or less
   * - Corrected request at most two cycles after a redirect
     - Cycles from the redirect to the corrected request
     - Largest figure 2 or less

``targets`` prints the figures. Gaps that include a cycle without room or a
redirect are left out. The gaps after overrides by an ITP target are also
listed apart, and the run on ``itp_dispatch`` must measure some.

Accuracy
--------

``make accuracy`` runs the accuracy study on the model: RISC-V programs
from ``dv/tests/cases/programs`` and synthetic streams, a block-based front
end that predicts 20 blocks ahead of resolution with speculative history
and repair, and training at commit. It compares the TAGE path without the
loop predictor with a gshare of 2^16 two-bit counters under the same
harness and fails when the TAGE path does not give at least 25% fewer
conditional mispredictions over all workloads. ``make accuracy-loop``
reports the same front end with and without the loop predictor on the
nested-loop workloads, with no target.

``make accuracy`` also runs the TAGE path a second time with the model's
ITP, which gives the target of each block's indirect slot from the folded
global history and the path history before the block and trains at
commit. The path history is restored and shifted on every redirect as
the global history is, with the ITP on or off. The script reports the
target mispredictions per 1,000 indirect jumps and calls (``CfiIjump``
and ``CfiIcall``) with the ITP off, where the slot takes its BTB target,
and on. These figures have no target. A misprediction in an indirect
slot is counted apart from an indirect jump or call that no slot holds.
The front end has no return stack, so returns take their BTB target in
both runs. The TAGE figure against gshare is taken with the ITP off, as
the ITP changes no direction. It changes only the timing of redirects,
which on these traces leaves the count of conditional mispredictions
unchanged.

``python3 dv/accuracy/run.py --useful`` runs the TAGE path with the ITP
and prints, every 20,000 commits (``--sample-every``), the share of
nonzero useful counters in each TAGE table and of set useful bits in
each ITP table, then the allocations per table and the useful resets of
both predictors. It sets no target. Its last run over the long traces
(6.9 million instructions, 79 samples) printed the figures below.

.. list-table::
   :header-rows: 1

   * - Table
     - Mean share in use
     - Highest share
     - Allocations per 1,000 instructions
   * - TAGE T1
     - 2.7%
     - 7.5%
     - 0.20
   * - TAGE T2
     - 9.9%
     - 36.1%
     - 0.95
   * - TAGE T3
     - 9.7%
     - 41.3%
     - 3.86
   * - TAGE T4
     - 3.1%
     - 27.7%
     - 4.84
   * - TAGE T5
     - 0.8%
     - 11.5%
     - 2.16
   * - TAGE T6
     - 0.2%
     - 2.4%
     - 0.49
   * - ITP T1
     - 0.9%
     - 5.5%
     - 0.01
   * - ITP T2
     - 7.4%
     - 74.2%
     - 0.27
   * - ITP T3
     - 3.5%
     - 24.2%
     - 0.94
   * - ITP T4
     - 4.7%
     - 40.2%
     - 1.18
   * - ITP T5
     - 1.0%
     - 14.1%
     - 1.96

Useful counters and bits do rise in every table, so no training rule
keeps them at zero. TAGE made 86,455 allocations with 6 failures and the
ITP 30,073 with 87, so neither failed-allocation counter came near 255
and neither useful reset fired on these workloads. The reset paths are
reached only by the directed ``useful_reset`` cases.

In ``make test``, ``test_top_accuracy`` runs the nested-loop stream through
the top-level testbench and reports its conditional mispredictions per
1,000 committed instructions. It fails when nothing commits or the loop
predictor never overrides. It also runs the committed ``tree`` and
``dispatch`` traces (see below), so that compiled code is checked against
the model without the cross compiler. The ``dispatch`` run reports the
target mispredictions per 1,000 indirect jumps and calls, and fails
unless the ITP provides a target and is right where the BTB target was
wrong.

Short traces on the RTL
~~~~~~~~~~~~~~~~~~~~~~~

``make accuracy-rtl`` (``dv/accuracy/rtl.py``) measures the design
itself. It takes the first
50,000 instructions of each workload of ``make accuracy``, plus the 1,040
that the backend may walk past the oldest live entry, and runs them
through the top-level testbench with every check on until the 50,000 have
committed. The fetch model is always ready, there are no replays, the
only confirming redirects are those at offset 14 (see `Testbench`_), and
the backend redirects 0 to 4 cycles and commits 0 to 10 cycles after it
has walked a block. A conditional misprediction is
a redirect of kind ``CfiCond`` at an offset where the entry's final
prediction holds a conditional slot with the other direction. It counts
once its instruction has committed, and the figures are per 1,000
committed conditional branches.

A gshare cannot run on the design, so the script runs it on the model's
front end over the same committed instructions with the design's training
delay. The testbench measures the delay of each committed block as the
number of blocks that fired s0 from the block itself up to the cycle of
its u3 write, because those blocks predicted without its training. The
front end draws each block's delay from that distribution, and its
redirects take no time, so the first blocks of a corrected path also
predict before the mispredicted block trains, as on the design. The
model's own TAGE path runs in the same harness beside gshare, which shows
how closely the harness follows the design.

Each trace runs with ``CTRL.LOOP_EN`` = 0, so that the design's TAGE path
is compared with gshare as in ``make accuracy``. The testbench writes
``CTRL`` over the register port during the sweep after reset, reads it
back before the start redirect, and fails if a slot takes the loop
prediction while the enable is clear. The nested-loop workloads
(``loops``, ``matrix`` and ``acc_nested_loops``) also run with
``LOOP_EN`` = 1 for the loop predictor's effect.

The traces that hold indirect jumps or calls (``dispatch``, ``fptr``,
``interp``, ``switch`` and ``vcall``) also run with ``ITP_EN`` = 0 and
``LOOP_EN`` = 0. The short-trace testbench takes the whole ``CTRL``
value for these runs, writes it during the sweep after reset with the
seed of the other runs, and fails if a block takes the ITP target while
the enable is clear. An indirect misprediction is a redirect of kind ``CfiIjump`` or
``CfiIcall``, BTB misses included, and it counts once its instruction has
committed. The figures are per 1,000 committed indirect jumps and calls.
The model's TAGE path with and without the ITP runs beside them, each at
the training delays of its own design run. The script takes these
options:

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--reset-enables``
     - Runs each trace once with ``CTRL`` as after reset (loop predictor
       on) and writes no register
   * - ``--instructions COUNT``
     - Committed instructions per trace, 50,000 by default
   * - ``--only NAME ...``
     - Workloads to run, by the names of ``make accuracy``
   * - ``--jobs COUNT``
     - Design runs in parallel, two by default

Like ``make accuracy``, the target needs ``gcc-riscv64-unknown-elf`` and
``qemu-user``, so it is not part of CI. Its 22 design runs take about
nine minutes with two runs in parallel, and each run takes 18 to 103
seconds. The
requirement's target is judged by ``make accuracy`` on long traces, so
``make accuracy-rtl`` sets no target. It fails only when a design run
fails a check.

The figures below come from ``make accuracy-rtl`` over 700,090 committed
instructions and 128,659 conditional branches, in conditional direction
mispredictions per 1,000 conditional branches.

.. list-table:: TAGE path on the RTL against gshare, ``LOOP_EN`` = 0
   :header-rows: 1

   * - Workloads
     - RTL
     - gshare
     - Reduction
     - Model TAGE path, same harness
   * - RISC-V programs
     - 99.44
     - 167.11
     - 40.5%
     - 97.30
   * - Synthetic streams
     - 93.47
     - 172.97
     - 46.0%
     - 93.22
   * - All workloads
     - 96.53
     - 169.96
     - 43.2%
     - 95.31

.. list-table:: Loop predictor on the RTL, nested-loop workloads
   :header-rows: 1

   * - Workload
     - ``LOOP_EN`` = 1
     - ``LOOP_EN`` = 0
     - Change
   * - ``loops``
     - 13.56
     - 15.87
     - −14.5%
   * - ``matrix``
     - 2.96
     - 3.65
     - −19.0%
   * - ``acc_nested_loops``
     - 8.32
     - 15.27
     - −45.5%
   * - All three
     - 8.95
     - 13.81
     - −35.2%

The ITP figures are target mispredictions per 1,000 committed indirect
jumps and calls, with ``LOOP_EN`` = 0 in both runs.

.. list-table:: ITP on the RTL, ``ITP_EN`` = 1 against 0
   :header-rows: 1

   * - Workload
     - Indirect jumps and calls
     - ``ITP_EN`` = 1
     - ``ITP_EN`` = 0
     - Reduction
     - Model with and without the ITP, same harness
   * - ``dispatch``
     - 2,448
     - 596.41
     - 995.92
     - 40.1%
     - 585.78 and 957.52
   * - ``fptr``
     - 1,763
     - 869.54
     - 884.29
     - 1.7%
     - 876.91 and 881.45
   * - ``interp``
     - 2,686
     - 486.60
     - 922.93
     - 47.3%
     - 490.69 and 914.00
   * - ``switch``
     - 835
     - 461.08
     - 882.63
     - 47.8%
     - 457.49 and 834.73
   * - ``vcall``
     - 2,593
     - 69.80
     - 834.49
     - 91.6%
     - 76.36 and 849.54
   * - All five
     - 10,325
     - 471.28
     - 908.18
     - 48.1%
     - 472.45 and 896.16

``fptr`` calls one of eight functions picked by a pseudo-random number,
so about 875 of every 1,000 calls miss with any predictor.

Short traces start from cold tables, so the rates are far above those of
``make accuracy``. The reduction against gshare is also larger than on long
traces. Part of the difference is the harness, in which the first blocks of
a corrected path predict before the mispredicted block trains, and gshare
suffers more from that on tight loops. Overlapping reads of one counter all write back the
value they read plus or minus one, so on ``matrix`` the gshare
mispredictions triple once the delay exceeds four blocks.

Committed traces
~~~~~~~~~~~~~~~~

The short traces of the RISC-V programs are kept in
``dv/tests/cases/traces``, about 12 kB in all. They were written by the
command below, which you should rerun after a program changes. Each file
names the command and the versions of the compiler and emulator in its
comments. ::

    python3 dv/accuracy/rtl.py --write-traces dv/tests/cases/traces

A trace is gzip-compressed text with one record per line:

.. list-table::
   :header-rows: 1

   * - Record
     - Meaning
   * - ``dbp-trace 1``
     - First line, the format
   * - ``# TEXT``
     - Comment
   * - ``name NAME``, ``instructions COUNT``
     - Workload and number of instructions
   * - ``i ADDRESS SIZE KIND``
     - One instruction, with its byte address in hexadecimal, its size in
       bytes and its ``CfiKind`` value
   * - ``r ADDRESS COUNT``
     - COUNT instructions executed in sequence from ADDRESS. Every run but
       the last ends with a taken instruction whose next PC is the address
       of the following run.
   * - ``e ADDRESS TAKEN``
     - Next PC and direction of the last instruction

Prefetch figure
~~~~~~~~~~~~~~~

``make prefetch`` (``dv/accuracy/prefetch.py``) measures what the
prefetcher saves on the RTL. It compiles the two programs of
``dv/tests/cases/programs/large``, traces them under QEMU user mode, and
runs the first 120,000 instructions of each, plus the 1,040 that the
backend may walk ahead, through the top-level testbench twice, with
``CTRL.PF_EN`` clear and set and every check on. Both programs call
functions from a bank of 768 distinct functions of about 250 bytes each
(``bank.h``). ``large_walk`` calls all of them in address order, over and
over, and ``large_phases`` calls runs of 64 of them in address order,
picking each run at random. Their code is several times the size of the
cache model, so fetch keeps missing with the prefetcher off.

The runs use the default settings of the cache and L2 models (a 32 KiB
cache), seed 631, a fetch model that is always ready apart from its
misses, and the backend of ``make accuracy-rtl``, which redirects 0 to 4
cycles and commits 0 to 10 cycles after it has walked a block. For each
program and ``PF_EN`` value the script prints the committed instructions,
cycles and IPC, the demand misses and fetch stall cycles per 1,000
committed instructions, the prefetch requests, and the prefetch refills
(lines installed without the demand flag). A fetch stall cycle is one in
which fetch waits for a missing line. The figure has no target. The
script fails when a design run fails a check or needs more than 12 cycles
per instruction, and when a trace cannot be made. Like
``make accuracy`` it needs ``gcc-riscv64-unknown-elf`` and ``qemu-user``,
so it is not part of CI.

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--instructions COUNT``
     - Committed instructions per run, 120,000 by default
   * - ``--only NAME ...``
     - Programs to run, by file name without ``.c``
   * - ``--jobs COUNT``
     - Design runs in parallel, four by default
   * - ``--build-dir PATH``
     - Traces and figures, ``build/prefetch`` by default

Cover points
------------

Each test prints the counts of these points at the end. The counts that
the model keeps (``btb_*``, ``bim_*``, ``tage_model_*``, ``loop_model_*``,
``ras_model_*``) are printed with them.

.. list-table::
   :header-rows: 1

   * - Point
     - Counted when
   * - ``redirect_taken``, ``redirect_target``, ``redirect_not_taken``
     - A redirect corrects a missed taken instruction, a wrong target or a
       wrong taken prediction
   * - ``redirect_kind_mismatch``
     - A redirect corrects the kind or length of a taken instruction whose
       end offset and target were right
   * - ``redirect_fall_through``, ``redirect_split_end``
     - A not-taken end with the wrong next PC, or an end inside an
       instruction (end offset 15 over a 4-byte instruction at offset 14
       included)
   * - ``redirect_kind_*``
     - A redirect of that kind is sent
   * - ``redirect_replay``, ``replay_void``, ``replay_empty``
     - A replay, one that voids its entry, one with ``empty`` set
   * - ``redirect_confirm``
     - A redirect that agrees with the prediction
   * - ``redirect_back_to_back``, ``commit_and_redirect``
     - Redirects in consecutive cycles, a redirect and a commit together
   * - ``redirect_queue_full``, ``redirect_waits_for_commit``,
       ``redirect_of_youngest``
     - A redirect with 63 or 64 entries live, one whose corrected block
       must wait for a commit, one that names the youngest entry
   * - ``redirect_queue_full_deep_stack``
     - A redirect with 63 or 64 entries live while the return stack holds
       8 or more addresses
   * - ``illegal_redirect``, ``illegal_commit``, ``commit_before_start``,
       ``commit_and_redirect_same_entry``
     - Dropped transfers of each kind
   * - ``straddle_start``
     - A block starts at offset 0 behind a 4-byte instruction at offset 15
   * - ``two_slots``, ``slot1_taken``, ``cut_block``,
       ``two_history_bits``, ``slot_kind_*``
     - Final predictions of each shape
   * - ``btb_alloc_invalid``, ``btb_alloc_victim``, ``btb_buffer_rewrite``,
       ``btb_hit_rewrite``, ``btb_hit_keep``, ``btb_invalidate``
     - The BTB training steps
   * - ``btb_buffer_gap_decides``
     - A commit allocates where a buffer without empty positions would
       still have held the record, or the other way round
   * - ``long_stall``
     - An entry holds a slow instruction from a ``.stall`` directive
   * - ``bim_train_taken``, ``bim_train_not_taken``
     - Bimodal counter updates
   * - ``read_meets_write_same_row``, ``read_after_write_same_row``
     - A block reads a BTB set, bimodal row or TAGE row in the cycle that a
       commit writes it, or in the cycle after
   * - ``redirect_meets_commit_row``, ``tage_read_meets_write``
     - The same for the first block after a redirect, and for a TAGE row
   * - ``tage_provider_tagged``, ``tage_alt_used``
     - A final conditional slot predicted by a tagged table, and one that
       took the alternate over a weak provider
   * - ``tage_beats_base``
     - A committed slot whose tagged provider was right where the bimodal
       counter was wrong
   * - ``tage_alloc``, ``tage_alloc_fail``, ``tage_useful_reset``
     - Commits with each TAGE allocation outcome
   * - ``tage_alloc_both_slots``, ``tage_alloc_fail_both_slots``,
       ``loop_alloc_both_slots``
     - A commit that allocates, or fails to allocate, for both slots
   * - ``useful_reset_near_redirect``, ``useful_reset_blocks_in_flight``
     - A useful-counter reset within 16 cycles of a redirect, and one with
       8 or more entries live
   * - ``fold_zero_at_one_width``
     - A block whose history of 30 or more bits, with 8 or more ones,
       folds to zero at one width of a table and not at another
   * - ``loop_override``, ``loop_override_differs``, ``loop_beats_tage``
     - A slot that took the loop prediction, one where it differed from
       TAGE, and a committed slot where it was right and TAGE was wrong
   * - ``loop_alloc``, ``loop_wrong_path_undone``,
       ``loop_restore_applies_outcome``
     - A loop allocation, a restore that changed a speculative count, and
       one that applied an outcome of the redirected entry
   * - ``ras_return_predicted``, ``ras_return_btb_target``, ``ras_pop_push``
     - A return that took the stack top, one that took the BTB target
       because the stack was empty, and a pop-then-push with a top
   * - ``ras_overflow``, ``ras_long_call``
     - A push onto a full stack, and a return whose address was pushed
       more than 128 blocks earlier
   * - ``ras_wrong_path_push``, ``ras_wrong_path_undone``
     - A redirect that squashes a block that pushed, and a restore that
       changed the top or count
   * - ``ras_path_checked``, ``ras_path_checked_nonempty``
     - The check of the return stack against the true path's in the cycle
       after a redirect, and one with a non-empty stack
   * - ``exact_return_checked``
     - A return committed after the label of ``CASE_RETURNS``, predicted
       taken at its own offset
   * - ``ras_checked_after_redirect``, ``ras_checked_nonempty``
     - The return-stack check of the first block after a redirect, and
       one with a non-empty stack
   * - ``guess_seen``, ``override_after_hit``, ``override_after_miss``
     - A micro-BTB guess is seen in a request, and an override follows a
       learned guess or the fall-through
   * - ``ubtb_off_block``, ``tage_off_block``, ``loop_off_block``,
       ``ras_off_block``, ``itp_off_block``
     - A block written with that part off
   * - ``ubtb_on_again``, ``tage_on_again``, ``loop_on_again``,
       ``ras_on_again``, ``itp_on_again``
     - A block with the part on whose predecessor in s0 had it off
   * - ``ubtb_off_override``, ``ubtb_off_hit_masked``
     - A block with the micro-BTB off that was overridden, and one whose
       final block the micro-BTB had learned
   * - ``tage_provider_masked``, ``loop_override_masked``,
       ``ras_top_masked``, ``itp_target_masked``
     - A block with the part off that a tagged provider, a confident loop
       entry, the stack top or an ITP target would have predicted
   * - ``tage_off_commit_trains_base``, ``loop_off_commit``,
       ``ras_off_commit``, ``itp_off_commit``
     - A commit with the part off of an entry with a confirmed conditional
       slot, with a taken call, return or pop-then-push, or with a taken
       indirect jump or call in its indirect slot
   * - ``redirect_across_enable_change``
     - A redirect that squashes blocks whose enables differ from those of
       its entry
   * - ``flush``, ``flush_queue_full``, ``flush_blocks_in_flight``
     - A sweep starts, with 63 or 64 entries live, and with blocks past s0
       that have not written s3
   * - ``flush_block_finishes_in_sweep``, ``flush_resumed``
     - A block that entered s0 before the sweep writes s3 during it, and s0
       fires in the first cycle after a sweep
   * - ``flush_redirect_in_sweep``, ``flush_ignored_busy``
     - A redirect taken during a sweep, and a flush written while one runs
   * - ``flush_commit_in_sweep``, ``flush_commit_after_sweep``,
       ``flush_commit_untrained``
     - A commit of an entry predicted before the last sweep, taken during
       it or after it, and a commit that does not train
   * - ``redirect_meets_override``
     - A redirect in the cycle in which the block in s2 has a final
       prediction that differs from the guess seen in its request
   * - ``request_meets_override_flush``
     - A fetch request taken in the cycle of the flush after an override
   * - ``last_entry_redirect_meets_commit``
     - A redirect of the block in the 64th live entry, taken with a commit
   * - ``consecutive_commits_bim_row``, ``consecutive_commits_bim_counter``,
       ``consecutive_commits_btb_row``, ``consecutive_commits_tage_row``,
       ``consecutive_commits_itp_row``
     - Commits in consecutive cycles that write one bimodal row, one
       bimodal counter, one BTB set, one TAGE row or one ITP row
   * - ``consecutive_commits_itp_alloc_row``
     - A commit that writes the ITP entry which the commit of the cycle
       before allocated
   * - ``ras_restore_meets_commit``, ``loop_alloc_meets_restore``
     - A commit whose u2 comes in the cycle of a restore, where the
       restored stack reaches the committing entry's slot, or where the
       commit allocates a loop entry
   * - ``flush_redirect_two_before_sweep``, ``flush_redirect_before_sweep``,
       ``flush_redirect_at_sweep``, ``flush_redirect_after_sweep``
     - A redirect taken two cycles or one cycle before a sweep starts, in
       its first cycle, or in its second
   * - ``flush_u3_meets_sweep``, ``flush_u3_meets_sweep_edge_row``,
       ``flush_u2_at_sweep``
     - A commit that trains with its u3 write in the first cycle of a
       sweep, one of them on BTB set or bimodal row 0 or 511, and a
       commit whose u2 is in that cycle, so that it does not train
   * - ``flush_in_reset_sweep``, ``flush_last_busy_cycle``,
       ``flush_first_idle_cycle``, ``flush_meets_start``
     - A flush written during the initialization sweep, in the last cycle
       of a flush sweep, in the first cycle after one, and in the first
       ready cycle after reset, the cycle of the start
   * - ``itp_provided_ijump``, ``itp_provided_icall``
     - A block that ends with its indirect slot of that kind, taken to a
       target from a tagged ITP table
   * - ``itp_provider_t1``, ``itp_provider_t2``, ``itp_provider_t3``,
       ``itp_provider_t4``, ``itp_provider_t5``
     - Such a block whose target came from a provider of that table, with a
       confidence above 0
   * - ``itp_alt_t1``, ``itp_alt_t2``, ``itp_alt_t3``, ``itp_alt_t4``
     - Such a block whose target came from an alternate of that table,
       behind a provider of confidence 0
   * - ``itp_btb_fallback``, ``itp_weak_provider_btb``
     - A block that ends with its indirect slot, with the ITP on, taken to
       the BTB target because no table hit, or because the provider had a
       confidence of 0 and no alternate
   * - ``itp_beats_btb``
     - A committed indirect slot whose ITP target was right where the BTB
       target was wrong
   * - ``itp_target_replaced``
     - A commit whose provider had the wrong target and a confidence of 0,
       so that the target is replaced
   * - ``itp_weak_provider_alt_right``, ``itp_weak_provider_alt_wrong``
     - A commit whose provider had a confidence of 0 and a wrong target,
       and whose alternate gave another target, right or wrong
   * - ``itp_longest_miss``
     - A commit whose target T5 mispredicted
   * - ``itp_alloc``, ``itp_alloc_fail``, ``itp_useful_reset``,
       ``itp_model_alloc_second``
     - Commits with each ITP allocation outcome, and an allocation in the
       second shortest candidate
   * - ``itp_alloc_tage_off``, ``tage_and_itp_alloc``
     - An ITP allocation of a block with TAGE off, and a commit that
       allocates in both predictors
   * - ``itp_useful_reset_near_redirect``,
       ``itp_useful_reset_blocks_in_flight``
     - An ITP useful-bit reset within 16 cycles of a redirect, and one with
       8 or more entries live
   * - ``itp_read_meets_write``, ``redirect_meets_commit_itp_row``
     - A block reads an ITP row in the cycle that a commit writes it, and
       the first block after a redirect reads one in that cycle or the
       cycle after
   * - ``itp_override``
     - The bubbles after an override by an ITP target are measured
   * - ``ras_return_after_icall``
     - A return that took the stack top pushed by an indirect call
   * - ``redirect_queue_full_indirect``, ``redirect_back_to_back_indirect``
     - A redirect of an indirect target with 63 or 64 entries live, and
       redirects in consecutive cycles, one of an indirect target
   * - ``flush_indirect_in_flight``, ``flush_indirect_live``,
       ``flush_commit_untrained_indirect``
     - A sweep starts with a block past s0 or a live entry that holds an
       indirect slot, and a commit of a taken indirect jump or call that
       does not train
   * - ``pf_probe``, ``pf_line_b``, ``pf_no_xlate``
     - A probe taken, one taken for the second line of a block that ends
       with a taken 4-byte instruction in the last halfword of its line,
       and a response without a translation
   * - ``pf_final_moved_back``, ``pf_final_behind_scan``,
       ``pf_fetch_passes_scan``
     - A redirect moves the final pointer back, one leaves the last probed
       entry outside the window, and fetch passes an entry whose probe was
       presented and not taken
   * - ``pf_en_cleared_in_flight``, ``pf_en_set_again``
     - ``PF_EN`` cleared with probes in flight, and set again
   * - ``mq_prefetch_open``, ``mq_demand_open``
     - A probe result and a demand miss each open an entry
   * - ``mq_demand_merge_w``, ``mq_demand_merge_wait``,
       ``mq_demand_merge_issued``, ``mq_demand_merge_fill1``,
       ``mq_demand_merge_filled``, ``mq_demand_late``
     - A demand miss merges into a prefetch of its line in the write stage,
       waiting, issued or filling, and a late merge is counted
   * - ``mq_demand_skips_stale``
     - A demand miss opens an entry beside a stale prefetch of its line
   * - ``mq_prefetch_drop_w``, ``mq_prefetch_drop_wait``,
       ``mq_prefetch_drop_issued``, ``mq_prefetch_drop_fill1``,
       ``mq_prefetch_drop_filled``, ``mq_prefetch_drop_retiring``
     - A probe result meets its line in the write stage, waiting, issued,
       filling, filled or retiring, and is dropped
   * - ``mq_prefetch_drop_issued_stale``
     - A probe result is dropped by a stale entry of its line that holds a
       demand miss
   * - ``mq_prefetch_meets_w_merge``
     - A probe result meets a demand merge in the write stage into an entry
       that an invalidation has just made stale
   * - ``mq_retiring_after_reissue``
     - A line requested again after a stale fill with an error opens its
       retiring window and drops a probe result
   * - ``mq_miss_withdrawn``
     - The cache withdraws a waiting demand miss to take the last beat of
       its line
   * - ``mq_inval_frees_wait``, ``mq_inval_frees_retiring``,
       ``mq_inval_stales_issued``, ``mq_inval_request_held``,
       ``mq_inval_stales_skid``
     - An invalidation frees a waiting prefetch and a retiring entry, and
       marks stale an issued line, a line in the request register and
       beats in the skid buffer
   * - ``mq_inval_waits_midline``, ``mq_first_beat_withdrawn``
     - An invalidation waits while a line is mid-way on the refill port,
       and a presented first beat is withdrawn for it
   * - ``mq_inval_demand_waiting``, ``mq_inval_keeps_demand``,
       ``mq_reissue``, ``mq_stale_beat_dropped``
     - An invalidation taken while a demand miss waits with ready low, one
       that keeps a waiting demand line, a stale demand line requested
       again, and a stale beat dropped
   * - ``mq_release_frees``, ``mq_release_spares_merge``
     - A redirect frees a waiting prefetch, and spares one that a demand
       miss merges into
   * - ``mq_head_held_for_merge``
     - The beat at the skid buffer's head is held in the cycle in which a
       demand miss merges into its entry
   * - ``mq_full_probes_in_flight``, ``mq_demand_waits_for_entry``,
       ``mq_demand_waits_for_results``
     - No room with probes in flight, and a demand miss that waits for an
       entry or for probe responses
   * - ``mq_fill_out_of_order``, ``mq_refill_held``, ``mq_skid_full``,
       ``mq_l2_request_held``
     - Lines returned out of request order, and backpressure on the refill
       port, the fill channel and the L2 request channel
   * - ``mq_error_demand_line``, ``mq_error_prefetch_line``
     - A refill beat with the error flag on a demand line and on a
       prefetch line
   * - ``mq_protocol_unknown_id``, ``mq_protocol_after_last``,
       ``mq_protocol_unasked``
     - Fill beats with an ID that has nothing outstanding, after a last
       beat, and for the request that still waits on the L2 request
       channel
   * - ``mq_reset_fills_outstanding``, ``mq_miss_first_cycle``
     - A reset with lines in flight to the L2, and a demand miss taken in
       the first cycle after the release
   * - ``mq_counters_checked``, ``mq_counter_timing_checked``
     - Counters 24 to 33 read and compared with the model when the queue is
       empty, and read back to back under traffic

Coverage
--------

``make coverage`` runs every test under ``dv/tests`` on simulators built
with Verilator's line coverage, merges the counts of all runs with
``verilator_coverage`` and prints the line and branch coverage of
``rtl/`` for each unit and for the block, followed by the counts of the
cover points above. The builds and runs go to ``build/cov``, apart from
the plain builds. ``build/cov/report`` holds the merged counts, the full
report with every point that was never reached, and annotated sources.
Set ``DBP_COVERAGE=1`` to get the same builds from a ``pytest`` run of
your own.

Only points whose source file is in ``rtl/`` count, so the bound
checkers, the wrapper and the macro models stay out although they sit in
the design's hierarchy. The counts of one source position are summed over
every instance, parameter set and test. A branch is one arm of a
decision:

- each arm of an ``if``, including the ``else`` that is left out
- each arm of an ``if`` and ``else if`` chain
- each case item, ``default`` included
- each side of a ``?:`` in a procedural or continuous assignment

A line is a source line inside a procedural block, a function or a
branch arm, and it is covered when a point that holds it was reached.
Continuous assignments without ``?:`` and declarations carry no point,
so they are not counted. The builds read ``dv/coverage/package.vlt``,
which keeps the scope of ``dbp_pkg``, because Verilator drops the points
of package functions along with an unused package scope. A package
function counts every call, the calls from the checkers included.

Note that Verilator places the count of an ``if`` arm or case item after
its last statement. An arm of a function that ends in ``return`` is
therefore never counted and shows up as a hole. A function whose only
``return`` is its last statement is counted in full.

The target fails when either block figure is below 90%, when a cover
point of the table above was not hit by any top-level run, when a test
failed or was skipped, when a file in ``rtl/`` has no point, or when an
exclusion no longer holds. ``redirect_kind_*`` stands for all eight
kinds and ``slot_kind_*`` for every kind but ``CfiNone``. Exclusions are
kept in ``dv/coverage/exclusions.csv``, one point a row, with the text
that its line must still hold and the reason that no test can reach it.
An excluded point that a test reaches fails the target.

The last full run, on the complete design with the prefetcher, printed
the figures below. All 460 tests passed, and all 229 cover points were
hit. The four exclusions are the two checkpoint-offset functions of
``dbp_pkg``, which only elaboration evaluates. In a clean clone on eight
cores its tests took 351 s after the simulators were built.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``dbp_bim``
     - 54 of 54
     - 22 of 22
   * - ``dbp_btb``
     - 199 of 199
     - 66 of 66
   * - ``dbp_ftq``
     - 191 of 191
     - 98 of 98
   * - ``dbp_hist``
     - 71 of 71
     - 35 of 35
   * - ``dbp_hist_fold``
     - 57 of 57
     - 8 of 8
   * - ``dbp_hist_window``
     - 1 of 1
     - 2 of 2
   * - ``dbp_itp``
     - 72 of 72
     - 12 of 12
   * - ``dbp_itp_train``
     - 120 of 120
     - 41 of 41
   * - ``dbp_loop``
     - 121 of 121
     - 26 of 26
   * - ``dbp_loop_train``
     - 150 of 150
     - 43 of 43
   * - ``dbp_mq``
     - 226 of 226
     - 103 of 103
   * - ``dbp_pf``
     - 90 of 90
     - 47 of 47
   * - ``dbp_pkg``
     - 47 of 47
     - 11 of 11
   * - ``dbp_pred``
     - 213 of 213
     - 68 of 68
   * - ``dbp_ram_1r1w``
     - 14 of 14
     - 6 of 6
   * - ``dbp_ras``
     - 210 of 210
     - 113 of 113
   * - ``dbp_regs``
     - 130 of 130
     - 51 of 52
   * - ``dbp_rst_sync``
     - 5 of 5
     - 2 of 2
   * - ``dbp_sweep``
     - 15 of 15
     - 9 of 9
   * - ``dbp_tage``
     - 82 of 82
     - 20 of 20
   * - ``dbp_tage_train``
     - 217 of 217
     - 65 of 65
   * - ``dbp_top``
     - 45 of 45
     - none
   * - ``dbp_ubtb``
     - 46 of 46
     - 18 of 18
   * - Block
     - 2,376 of 2,376 (100.0%)
     - 866 of 867 (99.9%)

Before the miss queue's entries and the scan's read register had load
enables, the top-level runs alone reached every line and branch of
``dbp_pf``, ``dbp_mq`` and the lines that the prefetcher added to
``dbp_ftq`` and ``dbp_regs``, and so did the two unit testbenches alone for
their units. That split was not measured again after the enables were
added, and the figures above are of the whole suite.
Note that many rules of the scan and the miss queue sit in continuous
assignments, which carry no point. The second line of a block, the
response without a translation and the fill beat for a request that the
L2 has not taken are therefore checked by ``pf_line_b``, ``pf_no_xlate``
and ``mq_protocol_unasked`` rather than by the figures.

The one branch never reached is the carry into the high half of a counter
in ``dbp_regs``, which needs 2^32 events. It is not excluded, and
``a_counter_step`` of ``make formal`` proves it.

Formal
------

``make formal`` proves the properties that simulation reaches least
easily, with SymbiYosys on small sizes of the units, and then runs the
same properties as concurrent assertions of the bound checkers in four
top-level tests on the team's simulator. The target fails when a proof
fails, is undecided or runs past four minutes, and when a test fails or
an assertion fires. The harnesses and ``.sby`` files are in
``dv/formal``, and ``dv/formal/run.py`` runs every proof and cover task,
four at a time, into ``build/formal``. Run one with, for example::

    python3 dv/formal/run.py ftq_prove

Each harness instantiates the unit with the sizes below and leaves the
ports that the rest of the block drives free, apart from the assumptions
of the next table. The proofs read SystemVerilog through Yosys's
``read_slang``, which takes only immediate assertions and a clocked
``assert property`` of one expression, so every property is written a
second time as concurrent SVA in a bound checker. Assertions named
``l_`` are lemmas that make the induction close. They state invariants of
the harness and are not properties of the design.

.. list-table::
   :header-rows: 1

   * - Harness
     - Unit and sizes
     - Environment
   * - ``dbp_regs_formal``
     - ``dbp_regs`` behind the reset synchronizer, shipped sizes
     - Reset in the first cycle. An APB3 requester whose access phase
       follows its setup phase and holds its signals while it waits.
   * - ``dbp_tage_train_formal``
     - ``dbp_tage_train`` with 4 useful-counter rows per table
       (``Rows``)
     - Reset in the first cycle. Any commit on any cycle, with row indices
       below 4.
   * - ``dbp_itp_train_formal``
     - ``dbp_itp_train`` with 4 useful-bit rows per table (``Rows``)
     - Reset in the first cycle. Any commit on any cycle, with row indices
       below 4.
   * - ``dbp_ftq_formal``
     - ``dbp_ftq`` with 4 entries (``Depth``), and the prediction stages
       as the stage checker asserts them: s0 fires exactly when a started
       block has room, no redirect or override comes and no sweep runs,
       and s1 to s3 follow with their squashes. The s2 override is free.
     - Reset in the first cycle. Any redirect, commit, fetch ready, sweep
       and flush pulse, except that a redirect or commit of a live entry
       comes at least four cycles after the entry's request was taken.
   * - ``dbp_ras_formal``
     - ``dbp_ras`` with 4 queue entries (``QueueDepth``) and 4 stack
       entries (``Depth``), driven by the queue harness
     - As for the queue. Each block's stack operation and enable are
       free, and a commit applies the stack operation that its entry
       applied last, in s2 or at its last redirect. A commit takes its
       block's enable from the harness rather than from the meta memory.

The queue harness keeps a reference queue of its own (the live entries
in order, the start offsets and the flags of a table flush), built from
:doc:`interface`, and compares the design with it. Two environment rules
stand for parts of the design that the harnesses leave out, and both are
asserted in every simulation: the stage rules by ``dbp_pred_checker`` and
the meta that a commit reads by ``a_commit_meta`` of ``dbp_ftq_checker``.
The queue proof also shows that a commit trains with the enables and the
ITP meta that s3 wrote for its own entry after the entry was reserved,
which its harness checks against a reference copy of those fields. It
maps the memories to flops (``smtbmc --nomem``), because the induction
with memories kept as arrays did not finish in four minutes.
The four-cycle rule and a commit that agrees with its block, in kind and
length too, are rules that :doc:`interface` sets for the backend. The
stack harness's commit rule follows from the second, because the entry's
last operation is that of its request or of its last redirect. The proofs
sample the reset on clock edges, so they do not cover a reset that is
asserted and released between two edges.

.. list-table::
   :header-rows: 1

   * - Property
     - Proof assertions
     - Checker assertions
   * - No transfer is taken in reset
     - ``a_ready_reset``, ``a_reset_drops_transfer``,
       ``a_ctrl_by_transfer``, ``a_flush_cause``,
       ``a_err_clear_by_transfer``
     - ``a_ready_reset``, ``a_reset_drops_transfer``, ``a_ctrl_write``,
       ``a_ctrl_keep``, ``a_flush_cause``, ``a_err_clear``, ``a_err_hold``
       (``dbp_regs_checker``)
   * - ``apb_pslverr_o`` exactly on unmapped addresses
     - ``a_error_decode``, ``a_error_in_access``, ``a_error_reads_zero``
     - The same names (``dbp_regs_checker``)
   * - A counter adds its registered count, with the carry into the high
       half and the wrap, for counters 0 and 11
     - ``a_counter_step``
     - None: no simulation reaches the carry
   * - Allocation never overwrites an entry whose useful counter is
       nonzero
     - ``a_alloc_useful_zero``, ``a_alloc_useful_zero_at_write``,
       ``a_forward``
     - The same names (``dbp_tage_checker``)
   * - ITP allocation never overwrites an entry whose useful bit is set,
       allocates at most once per commit, only in a table longer than the
       provider, and never for a miss provided by T5 (review row I4)
     - ``a_alloc_useful_zero``, ``a_alloc_useful_zero_at_write``,
       ``a_forward``, ``a_alloc_onehot``, ``a_alloc_longer``,
       ``a_alloc_not_longest``
     - The same names (``dbp_itp_train_checker``)
   * - A commit trains with the meta written for its own entry, ITP part
       and enables included (review row I3)
     - ``a_train_meta``
     - ``a_train_meta``, ``a_commit_meta`` (``dbp_ftq_checker``)
   * - The commit, fetch and BPU pointers keep their order
     - ``a_live_max``, ``a_fetch_order``, ``a_idle_before_start``
     - The same names (``dbp_ftq_checker``)
   * - Every reserved entry trains once or is voided, and no commit trains
       an entry that is not live
     - ``a_reserved_live``, ``a_reserve_free``, ``a_reserve_in_order``,
       ``a_redirect_legal``, ``a_commit_legal``, ``a_train_reserved``,
       ``a_train_once``, ``a_train_flag``
     - ``a_reserved_live``, ``a_reserve_free``, ``a_train_reserved``,
       ``a_redirect_legal``, ``a_commit_accepted``, ``a_u1_cause``,
       ``a_u2``, ``a_u3``, ``a_train`` (``dbp_ftq_checker``)
   * - The corrected request is valid two cycles after a redirect with
       room, and s0 resumes in the cycle after the commit that frees a full
       queue, with a request in the next
     - ``a_redirect_s0_next``, ``a_redirect_request``,
       ``a_commit_resumes_s0``, ``a_commit_resumes_request``
     - The same names (``dbp_queue_checker``)
   * - When a new block takes a queue entry's return-stack slot in s2, no
       stack top, no link or snapshot of a live entry and no commit in u1
       or u2 names that entry, while every commit applies its entry's last
       stack operation (review row R2)
     - ``a_takeover_unnamed``
     - The same name (``dbp_queue_checker``)

Every proof is a k-induction (``mode prove``), so it holds for runs of
any length. The ``.sby`` file of each harness says why its sizes cover
the behaviour. The cover task of each harness shows that the assumptions
leave the interesting cases open: a full queue, a redirect and a commit
that the progress properties start from, a settling commit and a second
takeover of one entry, a TAGE allocation in every table for both slots,
an ITP allocation in every table, a commit that trains with the ITP
enabled, and an unmapped access, a flush and a write lost in reset on the register
port. The figures below are from one run of ``dv/formal/run.py`` with
four proofs at a time, which took 17 seconds in all.

.. list-table::
   :header-rows: 1

   * - Task
     - Mode
     - Depth
     - Time
   * - ``regs_prove``, ``regs_cover``
     - k-induction, cover
     - 3, 8
     - 3.4 s, 2.8 s
   * - ``tage_train_prove``, ``tage_train_cover``
     - k-induction, cover
     - 2, 6
     - 2.4 s, 5.5 s
   * - ``itp_train_prove``, ``itp_train_cover``
     - k-induction, cover
     - 2, 8
     - 1.6 s, 2.3 s
   * - ``ftq_prove``, ``ftq_cover``
     - k-induction, cover
     - 4, 13
     - 13.6 s, 7.1 s
   * - ``ras_prove``, ``ras_cover``
     - k-induction, cover
     - 4, 12
     - 8.7 s, 8.9 s

The miss queue's proof, its environment and times are described in
``dv/formal/README.rst``.

The simulation half of the target runs ``queue_full`` on ``recursion``,
``register_decode``, ``reset_first_access`` and the prefetch run
``random_traffic`` on ``random:51`` with every bound checker, and took
about 150 seconds. ``make formal-sim`` runs it alone, and the simulator
command is in ``tools/tools.mk``.

Planted faults
~~~~~~~~~~~~~~

``make formal-planted`` shows that each assertion can fire. Every row of
``dv/formal/planted.csv`` is a deliberate one-line fault, which
``dv/formal/planted.py`` applies to its own copy of the tree under
``build/formal/planted`` and never to the design. A row names its
property, the file, the old and new line, the run and the assertion that
must fire. The run is either the ``faults`` task of a harness, a bounded
check without the lemmas, or a top-level test in the simulator. The
``faults`` tasks check 6 to 18 cycles, as their ``.sby`` files explain.
They keep the assumptions and properties of the proof, so the design
without a fault passes them at any depth, and a failure can only come from
the fault.
The last run caught all 19 faults in about 90 seconds, two rows at a
time. Rows P16 to P18 plant faults in the ITP's allocation and P19 in the
meta that a commit trains with. Rows P20 to P25 plant faults in the miss
queue and the prefetch scan, and ``dv/formal/README.rst`` lists them.

In the simulator, the testbench ends a test at the first check of its
own that fails. It catches the planted faults of the pointer order, the
reservations and the progress properties before the checkers fire, so
those rows run in the proofs only.

Netlist checks
--------------

The release steps check the netlists as well as the RTL. ``make gate-test``
runs ``top_prefetch.mixed_traffic`` (random program 72, seed 1124) on the
synthesized netlist with the ASAP7 cell models and no delays, in the team's
simulator with unknown values. The run takes 1,321 cycles, drain and quiet
check included, and fails if it needs more than its limit of 3,000. Fetch
misses and prefetches pass through the netlist's prefetcher and miss queue
with fills returning out of order. The first invalidation is taken while a
prefetch is out at the L2, whose beats are then dropped as stale, and the
second while prefetches wait for their L2 requests. Four more follow at
random, six in all. The prefetch model checks the prefetch, L2 and refill
ports in every cycle. Counters 24 to 33 are read back to back under
traffic and again with the queue empty, and each read must equal the
model's total. The run also fails when ``PF_PROBES``, ``PF_PRESENT``,
``PF_ISSUED``, ``DEMAND_MISSES``, ``DEMAND_LATE`` or ``STALE_DROPS`` stays
at zero in the model (``GATE_TEST_COUNTED``). The netlist has none of the
observation points on ``trace``, so the RTL runs beside it on the same
inputs and supplies them. Every port that the bench checks against the
model comes from the netlist, and ``dv/gates/dbp_tb_netlist.sv`` also
compares each netlist output with the RTL's at every falling edge.

``make gate-reset`` starts the netlist alone from unknown values
(``dv/gates/dbp_gate_reset_tb.sv``). It checks in every cycle, during reset
and for 764 cycles after it, that the fetch request valid, the flush valid,
the redirect and commit readys, ``apb_pready_o`` and ``apb_pslverr_o`` are
known, that those readys rise in the cycle after the initialization sweep,
and that the first fetch request after a start redirect has the start PC.
It checks the same of the probe, L2 request and refill valids and of the
demand-miss, fill and invalidation readys, which rise with
``apb_pready_o``, and it stalls fetch for 40 cycles after the start so that
probes are taken and answered.

``make equiv`` proves the routed netlist of ``make pnr`` equal to the RTL,
with the register file macros compared at their pins.

What is not checked
-------------------

- The return-stack top on ``trace`` while the count is zero, and its top
  and count in a cycle that takes a redirect.
- Return-stack entries below the top against the true path. The trace
  shows only the top and the count, so the deeper entries are compared
  with the model alone. Outside ``test_top.py`` the true-path check runs
  but a case that makes none does not fail.
- The carry from bit 31 into bit 32 of a counter in simulation. No run
  comes near 2^32 events, so ``CNT_HI`` reads zero in every test and the
  pair is checked for tearing only in its low half. The step of the
  counters, carry and wrap included, is proved instead (``a_counter_step``
  in ``make formal``).
- The cycle in which the scan probes a line, at the top level. The
  scoreboard checks that every probe is legal and in order, and the scan's
  own testbench predicts the cycle of each probe.
- A probe without translation at the top level. No top-level case gives
  the cache model an untranslated page, so ``PF_NO_XLATE`` stays zero
  there. The scan's testbench and the model tests cover that outcome.
- The miss queue's outputs against the model outside the prefetch cases.
  The other top-level tests check them against the rules of the cache and
  the L2 and the port checker, and take ``PF_FLUSHED``, ``DEMAND_LATE``
  and ``STALE_DROPS`` as the design counts them. Invalidations and fill
  errors come only in the prefetch cases.
- Fetch stalls on cache misses in the five ``CASE_MEMORY`` cases (see
  `Running the tests`_).

Readings of the specification
-----------------------------

Where the specification leaves a choice, the testbench takes the reading
below.

- A slot that follows a taken slot is still reported valid in ``s3_final``,
  with its own direction, and its ``loop_used`` bit shows whether it took
  the loop prediction.
- The four-cycle rule for redirects and commits is counted from the first
  request of the entry that no flush voided. A request sent again after an
  override starts the count again.
- A redirect sends no flush when its entry was the youngest reserved one
  at the start of the cycle and it does not void the entry. An s0 block of
  the same cycle does not count as a younger entry.
- The pseudo-LRU bits of every set are zero after the sweep, so the first
  victim of a full set is way 0.
- After a block that falls through from a 4-byte instruction at offset 15,
  the next block starts at offset 0 of the next chunk, and its first
  instruction is at offset 1.
- A replay with ``empty`` set voids its entry even when it names a later
  instruction, and the instructions of the entry before it never train.
- A redirect may name an instruction whose outcome was predicted
  correctly, and it then acts like any other redirect.
- A pop at commit or in a restore raises no ``ras_underflow`` event.
- A block in s2 in the cycle a redirect is taken writes its slot and
  applies no stack operation, so ``ras_top`` shows none in that cycle. The
  restore of the next cycle replaces the top.
- A redirect's loop restore applies the direction of a slot at the
  redirect offset only when the redirect's kind is ``CfiCond``, as the
  history restore does.
- ``STATUS.RUNNING`` reads 0 in the cycle in which the start is taken and
  1 from the next cycle, as an error bit does.
- ``STATUS.BUSY`` reads 0 in the cycle between a ``FLUSH`` write and its
  sweep.
- ``loop_override`` counts every slot whose ``loop_used`` bit is set, a
  slot after the taken slot included.
- A redirect of a block with the loop predictor off restores the
  speculative counts from the block's snapshot and applies no outcome.
- A table flush clears the speculative loop counts with the entries, as
  the initialization sweep does. No memory write of a commit survives the
  sweep, including one in the sweep's first cycle.
