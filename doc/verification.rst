Verification
============

The top level is verified in cocotb on Verilator against a cycle-free
Python reference model. The model is written from :doc:`interface` and
:doc:`prediction` alone. The testbench drives ``dbp_top`` with a fetch
unit model and a backend model that executes a synthetic program, and it
compares every final prediction, every fetch request that survives and
every training event with the model. The design reports only the order of
table reads and writes, through its ``trace`` observation points. Every
compared value comes from the model.

The model covers the main BTB, the bimodal base and the fetch target
queue, which is what :doc:`prediction` specifies today, and the testbench
checks the micro-BTB through its guesses and its timing. TAGE, the loop
predictor, the history manager, the return address stack and the registers
are not modeled yet, and no accuracy figure is measured.

Running the tests
-----------------

``make test`` runs every test under ``dv/tests``. To run the top-level
tests alone, in parallel::

    python3 -m pytest -n 8 dv/tests/test_top.py

You can pick one case by its name, for example
``-k stream-random11-101``, and ``python3 -m pytest dv/tests/test_top_model.py
dv/tests/test_top_bench.py`` runs the model and bench checks that need no
simulator. Parallel runs need ``pytest-xdist``. Without ``-n`` the cases
run one after the other.

The simulator is built once in ``build/vtop`` from ``dv/sim.f`` and the
wrapper, with ``--assert`` and ``--x-initial unique``. It is rebuilt only
when a source file or an option changes. Each case runs in its own folder
under ``build/vtop/runs``. Set ``TOP_DEBUG=1`` to log the transfers and
observation events of every cycle.

Reference model
---------------

The package ``dv/model`` holds the tables and the queue of predicted
entries.

.. list-table::
   :header-rows: 1

   * - Class
     - Contents
   * - ``Btb``
     - Memory ways (valid, tag, offset, kind, RVC flag, target), and the
       flop-held valid bits, pseudo-LRU bits and allocation buffer
   * - ``Bimodal``
     - 512 rows of 16 two-bit counters
   * - ``Predictor``
     - Block prediction from a start PC, the live entries with their
       training meta and end offsets, redirect effects, and training at
       commit

``Predictor.predict`` returns the final prediction and the training meta
from the current memory contents. ``Predictor.commit`` decides every
update, changes the flop-held state at once and returns the memory writes
without applying them.

The scoreboard puts these calls in the order the trace gives. A block
written in s3 in cycle *t* is predicted from the memories as they were in
cycle *t* − 3, so it sees every memory write reported by ``u3`` before
that cycle and none after. A commit is trained when its ``u2`` event
comes, and its memory writes take effect after its ``u3`` event.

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
       into named ports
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
     - The model, ordered by the trace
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
  request, flush or observation event comes before the start.
- s0 fires in every cycle in which two entries are free, or one for the
  first block after a redirect, and never otherwise. Free entries are
  counted from the pointers at the start of the cycle. Cycles with a
  redirect or an override are exempt, because their s0 block is squashed.
- s0 reserves the next entry in order. Every block that fired s0 and was
  not squashed writes s3 three cycles later with the same index, and no
  other block does.
- Each s3 record equals the model's prediction for the start PC that the
  previous block, the start or the last redirect gives.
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
  its index, and nothing else does.
- Each dropped redirect or commit gives exactly one error event with its
  kind and index in the same cycle.
- The corrected request of a redirect is valid two cycles after it when
  fetch had taken every older request, and two cycles after the freeing
  commit when the redirect had to wait.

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
   * - ``.stall CYCLES``
     - The next instruction is slow: its entry commits no earlier than
       this many cycles after its first request, and every later entry
       waits behind it
   * - ``alu [N]``, ``c.alu [N]``
     - 4-byte or 2-byte instructions that are not control flow
   * - ``br LABEL PATTERN``, ``c.br LABEL PATTERN``
     - Conditional branch
   * - ``j``, ``c.j``, ``call``
     - Jump and call to a label
   * - ``jr``, ``c.jr``, ``callr``, ``c.callr``
     - Indirect jump or call to a list of labels, chosen in turn, at random
       or by ``period=0,1,...``
   * - ``ret``, ``c.ret``, ``poppush``, ``c.poppush``
     - Return and pop-then-push, which take the true return stack

A branch pattern is ``T``, ``N``, ``random``, ``bias=P``,
``period=TNN...``, ``loop=N`` (taken *N* − 1 times, then not taken),
``exit=N`` (not taken *N* − 1 times, then taken), or ``corr=A^B`` with
``&``, ``|`` and ``!``, on the last outcomes of the branches labelled
``A`` and ``B``.

.. list-table::
   :header-rows: 1

   * - Program
     - Content
   * - ``tight_loop``
     - Two blocks that jump to each other
   * - ``nested_loops``
     - Three nested loops with fixed trip counts and a loop over two chunks
   * - ``recursion``
     - Direct recursion 40 deep and mutual recursion 40 deep
   * - ``triples``
     - Correlated branch triples with XOR, AND and OR
   * - ``periodic``
     - Periodic patterns of lengths 2 to 13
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
     - The ten directed programs
     - Light backpressure, with cover points per program
   * - ``illegal``
     - Random program 21
     - Redirects of entries outside the live range, commits of entries
       that are not the oldest or while no entry is live (in the first
       cycle after the sweep), and a redirect of the entry committed in
       the same cycle
   * - ``queue_full``
     - ``tight_loop`` and random program 22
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

A test fails on the first check that fails, when a cover point that it
needs was not hit, when no block was committed, or when no commit comes for
4,000 cycles.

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

Cover points
------------

Each test prints the counts of these points at the end.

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
     - A block reads a BTB set or bimodal row in the cycle that a commit
       writes it, or in the cycle after
   * - ``guess_seen``, ``override_after_hit``, ``override_after_miss``
     - A micro-BTB guess is seen in a request, and an override follows a
       learned guess or the fall-through

Readings of the specification
-----------------------------

Where the specification leaves a choice, the testbench takes the reading
below.

- A slot that follows a taken slot is still reported valid in ``s3_final``,
  with its own direction.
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
- A redirect and a commit that are both dropped in one cycle are not
  driven, because ``trace`` has a single error field.
