Verification
============

The top level is verified in cocotb on Verilator against a cycle-free
Python reference model. The model is written from :doc:`interface` and
:doc:`prediction` alone. The testbench drives ``dbp_top`` with a fetch
unit model and a backend model that executes a synthetic program, and it
compares every final prediction, the speculative state that every block
saw, every fetch request that survives and every training event with the
model. The design reports only the order of table reads and writes,
through its ``trace`` observation points. Every compared value comes from
the model.

The model covers everything that :doc:`prediction` specifies: the main
BTB, the bimodal base, TAGE with its useful counters and allocation, the
global history and its folded registers, the loop predictor, the return
address stack and the fetch target queue. The testbench checks the
micro-BTB through its guesses and its timing. The register port is checked
only for the error response that :doc:`interface` gives it today.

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
cores the build takes about half a minute and the 30 cases a little under
two minutes more. Each case runs in its own folder under
``build/vtop/runs``. Set ``TOP_DEBUG=1`` to log the transfers and
observation events of every cycle.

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
     - The committed stack, the speculative top, one return-address slot
       and one snapshot per entry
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

The scoreboard makes these calls in the order the trace gives. Within one
cycle it runs, in this order: the restore of a redirect taken in the
cycle before, ``speculate`` for the block in s2, ``lookup`` for the block
in s1, and the training of the commit in u2.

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
   * - Backend model
     - ``dv/tests/top/top_backend.py``
     - Walks each fetched block along the true path, sends redirects and
       replays after random delays, commits in order
   * - Cycle checks
     - ``dv/tests/top/top_bench.py``
     - Pointer tracking, the rules below and the target measurements
   * - Scoreboard
     - ``dv/tests/top/top_scoreboard.py``
     - The model, ordered by the trace, and the table-event totals
   * - Programs
     - ``dv/tests/top/top_program.py``
     - Program format, true-path execution and the random program writer

The backend compares each block with the true path. The block diverges at
the first instruction where the true path leaves it: a taken instruction
before the end offset, a wrong direction or target at the end offset, a
predicted-taken end on an instruction that is not a control-flow
instruction, or an end offset inside a 4-byte instruction. It then sends a
redirect that names that instruction with its true kind, direction, RVC
flag and next PC. When that instruction is not a control-flow
instruction, the redirect has ``CfiNone`` and ``replay`` low. Replays
pick a random instruction of a live entry and set ``empty`` when it is the
first one of the entry, and now and then on a later one. A redirect can
also confirm an instruction that was predicted correctly. Commits carry
the conditional mask and the taken instruction of the entry as it ended.

The following are checked in every cycle:

- Both ready signals are low in reset and during the sweep, and rise
  exactly 514 cycles after the cycle in which ``rst_ni`` rises. No
  request, flush, observation event or table event comes before the
  start.
- s0 fires in every cycle in which two entries are free, or one for the
  first block after a redirect, and never otherwise. Free entries are
  counted from the pointers at the start of the cycle. Cycles with a
  redirect or an override are exempt, because their s0 block is squashed.
- s0 reserves the next entry in order. Every block that fired s0 and was
  not squashed writes s3 three cycles later with the same index, and no
  other block does.
- Each s3 record equals the model's prediction for the start PC that the
  previous block, the start or the last redirect gives: the start PC, next
  PC, end offset, taken flag, history bits, and each slot's valid flag,
  offset, kind and direction.
- Each s3 record's observed state equals the model's: the folded
  histories of all six tables, the return-stack top read in s1 when the
  stack is not empty, and which slots took the loop prediction. The folds
  of the first block after a redirect check the history restore.
- In the s1 cycle of the first block after a start or a redirect, the
  return-stack count and top on ``trace`` equal the model's correct-path
  stack. In every other cycle that takes no redirect they equal the
  model's stack after the updates of the cycle.
- Each table event pulses exactly where the model expects it: the TAGE
  events in the u2 cycle of the commit that raised them, ``loop_alloc`` in
  its u3 cycle, and ``ras_underflow`` in the s2 cycle of a block whose
  final prediction pops an empty stack.
- Every request presented, taken or not, is for the next entry in queue
  order and comes from a block past s0. The last request of an entry
  before it is redirected or committed equals the entry's final
  prediction.
- The micro-BTB guess of a block, seen in a request presented before its
  s2, is either the fall-through or the last final block of the same
  start PC written in s3 before the block's s0. A block is overridden
  only when some such guess differs from its final block, and a block
  whose final block is neither of them is always overridden.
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
  commit when the redirect had to wait.

A commit raises a TAGE event when some slot allocated, found no
candidate, or brought the failed-allocation counter to 255, and
``loop_alloc`` when it allocated a loop entry. Each test prints the totals
of every event, from the model and from the design.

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
   * - ``jr``, ``c.jr``, ``callr``, ``c.callr``
     - Indirect jump or call to a list of labels, chosen in turn, at random
       or by ``period=0,1,...``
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
   * - ``alias``
     - Two chunks that share a BTB set and tag, so each sees the other's
       branches
   * - ``indirect``
     - Indirect jumps and calls, returns from several call sites and
       coroutine switches
   * - ``two_slots``
     - Chunks with three and four branches, which cut blocks after slot 1
   * - ``buffer_gap``
     - A full BTB set, a stale way invalidated by an alias and held
       commits, so that a push drops an allocation record past an empty
       position of the buffer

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
     - ``tight_loop``, random program 22 and ``recursion``
     - Commits held until the queue is full, then redirects of the
       youngest entry, including the redirect that waits for a commit
   * - ``back_to_back``
     - Random program 23
     - Replays of older entries in the cycle after a redirect
   * - ``reset_traffic``
     - Random program 24
     - Three resets in mid-traffic at a random point in the cycle, each
       followed by the start in the first cycle after the sweep
   * - ``targets``
     - ``tight_loop`` and random program 26
     - No backpressure, short commit delays, and the target figures
   * - ``register_port``
     - ``tight_loop``
     - Every APB read and write completes with an error and zero data

A test fails on the first check that fails, on a failed assertion of a
bound checker, when a cover point that it needs was not hit, when no block
was committed, or when no commit comes for 4,000 cycles.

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
redirect are left out.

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
nested-loop workloads, with no target. On the RTL, ``test_top_accuracy``
runs the nested-loop stream through the top-level testbench and reports
its conditional mispredictions per 1,000 committed instructions. It fails
when nothing commits or the loop predictor never overrides.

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
   * - ``redirect_fall_through``, ``redirect_split_end``
     - A not-taken end with the wrong next PC, or an end inside an
       instruction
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
   * - ``ras_checked_after_redirect``, ``ras_checked_nonempty``
     - The return-stack check of the first block after a redirect, and
       one with a non-empty stack
   * - ``guess_seen``, ``override_after_hit``, ``override_after_miss``
     - A micro-BTB guess is seen in a request, and an override follows a
       learned guess or the fall-through

What is not checked
-------------------

- The useful-counter reset at the top level. ``alloc_fail`` makes
  allocations fail during a stream of mispredictions, but the best program
  found needs far more than a run's length to fail 255 times, so no test
  reaches the reset. The TAGE unit testbench drives it.
- The return-stack top on ``trace`` while the count is zero, and its top
  and count in a cycle that takes a redirect.
- Registers other than the error response of the register port.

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
- A block in s2 in the cycle a redirect is taken may or may not update the
  return stack, because the restore of the next cycle replaces it.
- A redirect's loop restore applies the direction of a slot at the
  redirect offset only when the redirect's kind is ``CfiCond``, as the
  history restore does.

Not yet tested
--------------

The register unit is not built, so the following wait for it: every
register field's reset value and access, PSLVERR on unmapped addresses,
the event counters against the model's event counts, enable changes in
mid-stream, and a table flush under traffic with live entries, which must
keep every entry live, suppress the training of the entries predicted
before the flush and resume from the held next PC. The top-level tests do
not reach a useful-counter reset, which the TAGE unit testbench covers.
