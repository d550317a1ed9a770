Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had not
taken part in it and worked concrete cases through it. A second review of
the plan added cases S1 to S4. Row A1 records a later change of a training
rule, found by the accuracy study. The plan of the indirect target
predictor (ITP) was reviewed the same way before its RTL was written, which
gave rows I1 to I5, and so was the plan of the instruction prefetcher and
its miss queue, which gave rows P1 to P5. Rows Q1 to Q3 are faults that the
protocol models of the miss queue (``make model``) found in the rules after
that review, before the queue's RTL was written. Row K1 is a fault of the
return stack found after release 1.2, whose fix changed the fetch request,
and the review of that change gave rows K2 and K3. Each row gives the failing case, its
severity, the fix now in the design (or why there is none), and the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After reset the queue is empty, so the first redirect, which carries
       the start PC, falls outside the live range, is dropped, and the
       block never starts.
     - high (hang)
     - The first redirect after reset is a start. Its index is not
       checked, it restores nothing, and its block takes entry 0.
     - Every top-level test starts this way; ``test_ftq`` ``test_start_redirect``
   * - R2
     - A function body runs about 128 blocks between its call and its
       return. The call's queue index is reused by a live block, so a
       return-stack link names the wrong entry and the restore repeats the
       error.
     - high
     - Before an index is reserved again, every reference to it is
       switched to its committed-stack position.
     - ``directed-return_stack-214``, ``queue_full-recursion-307``;
       ``test_ras_unit`` ``test_long_call``; ``make formal`` (ownership
       proof of the queue and the return stack, ``a_takeover_unnamed``)
   * - R3
     - A commit changes flop-held training state one cycle before its
       memory writes. A block that reads the flops later than its memories
       sees a mix that a model ordered only by s0 would not.
     - high (false mismatches)
     - The read stage of each kind of state and the write stage of each
       commit are fixed in :doc:`prediction`, and the observation points
       report them.
     - The scoreboard of every top-level test orders the model by the observation points; ``directed-same_row-213``
   * - R4
     - Two slots are predicted not taken and an unslotted branch later in
       the block redirects taken. The restore would shift three history
       bits where every path allows two.
     - high
     - A branch that was not in a slot adds no history bit, at prediction
       or on a redirect.
     - The fold check of every top-level test; ``directed-two_slots-209``
   * - R5
     - All 64 entries are live and the youngest redirects. Nothing younger
       is freed, so the corrected block waits for a commit instead of
       leaving in two cycles.
     - high (target)
     - s0 keeps the last entry for a redirect's corrected block. Only a
       redirect of the block that took that entry, before any commit,
       waits, and :doc:`interface` states this limit.
     - ``queue_full-tight_loop-302``, ``queue_full-recursion-307``; ``test_ftq`` ``test_redirect_queue_full``
   * - R6
     - A load at a block's first instruction is replayed. The entry stays
       live with nothing left to commit, the next commit is refused as out
       of order, and the queue hangs.
     - high (hang)
     - A replay at the start offset voids the entry, and the corrected
       block reuses its index.
     - ``test_ftq`` ``test_redirect_kinds``; replays in every random top-level stream
   * - R7
     - The redirect restore needs the slot layout and the history bits that
       leave each folded register, and reading them through the
       1,024-to-1 select after the checkpoint memory takes about 2.3 ns.
     - high
     - The history checkpoint keeps the slot layout and the outgoing bits.
     - The fold check of every top-level test; ``test_hist``
   * - R8
     - ``jalr x1, 0(x5)`` mispredicts. Without a pop-then-push kind the
       restore applies only a push or only a pop, and the stack ends one
       level off.
     - high
     - Redirect, commit and BTB kinds include pop-then-push.
     - ``directed-return_stack-214``, ``directed-indirect-208``;
       ``test_ras_unit`` ``test_pop_then_push``
   * - R9
     - The s2 override path (direction select, next-PC select, 38-bit
       compare, fan-out into the PC mux) is about 25 gate levels.
     - high (timing)
     - Provider and alternate select move to s1, and s2 selects
       precomputed one-bit mismatch flags.
     - ``make synth`` (layout estimate)
   * - R10
     - The useful-counter read-modify-write in one update stage takes
       about 2.2 ns.
     - medium (timing)
     - The update pipeline has four stages with forwarding between
       consecutive commits.
     - ``test_tage`` ``test_commit_meets_lookup``; ``make synth``
   * - S1
     - A BTB entry left by another process, or a partial-tag alias, marks
       a non-branch at the block's start as taken. The redirect names the
       instruction as not a control-flow instruction at the start offset,
       which voids the entry, so the false slot is never removed and the
       corrected block hits it again forever.
     - high (livelock)
     - A non-replay redirect of kind ``CfiNone`` keeps the instruction in
       the block and ends the block after it. The entry commits, and
       training invalidates the unconfirmed slot.
     - ``directed-alias-207``
   * - S2
     - A 4-byte instruction starts at offset 15 of chunk A, so the
       fall-through block E starts at A + 32 with the instruction's tail.
       E's first real instruction, at offset 1, traps. The redirect is
       not at E's start offset, so E stays live with nothing to commit and
       every later commit is refused.
     - high (hang)
     - A replay carries an ``empty`` flag when no earlier instruction of
       the entry remains, and the flag voids the entry. The fall-through
       after a straddling instruction is A + 32.
     - ``directed-straddle-206``; ``test_ftq`` ``test_redirect_kinds``
   * - S3
     - A table flush under traffic has no defined effect on live entries
       or on restart, so the queue, the update pipeline and the backend
       can each read it differently and the core hangs.
     - high
     - Rule for the register unit, stated in :doc:`interface`: a flush
       keeps every entry live for redirect and commit, suppresses the
       training of entries predicted before it, and resumes prediction
       from the held next PC.
     - ``table_flush-random34-701``, ``table_flush-random35-702``,
       ``table_flush-nested_loops-703``; ``test_top_regs``
       ``flush_status``; ``test_tage`` and ``test_loop_unit``
       ``test_table_flush``
   * - S4
     - After a redirect the corrected blocks shift up to six history bits
       before the restored head pointer can read the buffer, while the
       snapshot holds only four outgoing bits per table.
     - high
     - The snapshot keeps six outgoing bits per table for the shifts
       before the restored head is registered, and every snapshot's
       outgoing bits are read from the history at the block's own head
       before its s3 write.
     - ``test_hist`` ``redirect_four_bits``; the fold check of every
       top-level test
   * - A1
     - With 20 blocks in flight, the bimodal base trained at every
       conditional branch, including those that a tagged table provided,
       and the TAGE path gave 23.8% fewer conditional mispredictions than
       the gshare instead of the required 25%.
     - medium (target)
     - The bimodal base trains only at the offsets where it provided the
       direction and at conditional branches that were not in a slot. This
       is the usual TAGE update, in which only the provider's counter is
       trained.
     - ``make accuracy`` (27.3%); ``test_top_model``
       ``test_bimodal_skips_slots_with_a_tagged_provider``; the bimodal
       checker in every top-level test
   * - I1
     - An interpreter dispatches through one ``jr`` in a loop whose
       handlers hold jumps and indirects but no varying conditional. Every
       dispatch has the same start PC and direction history, so each ITP
       table holds one target for all opcodes.
     - high (no gain on the main workload)
     - A 16-bit path history, shifted by two bits folded from the target
       of every taken block, is hashed into every ITP index and tag. It is
       checkpointed with the global history, redone at an override and
       restored on a redirect.
     - ``test_top_itp`` ``dispatch_path`` (4 of 1,492 dispatch targets
       wrong in the second half, at least 58% without the path history);
       ``test_hist`` ``path_directed``, ``path_redirect_kinds``; the path
       check of every top-level test
   * - I2
     - A ``jr a5`` from a jump table is reported as a jump, whose form
       overlapped the indirect jump, so the BTB stores a jump and the ITP
       never predicts or trains it. A new kind 7 would also have landed on
       the ``COMMITS`` counter address.
     - medium
     - Jump is a ``jal`` that does not link, call a ``jal`` that links and
       indirect call (7) a ``jalr`` that links and is not a pop-then-push.
       ``REDIRECTS[7]`` and the ITP counters follow the release 1.0
       counters, whose addresses stay.
     - ``test_top_itp`` ``indirect_kinds``; ``test_top_regs``
       ``counters_model`` on ``itp_switch``,
       ``test_register_header_redirect_counters``
   * - I3
     - The provider has confidence 0 and target A, the alternate gives B,
       and the branch goes to C. The meta held A and a flag only, so
       training could not tell that the final target was wrong.
     - medium (wrong allocation, model mismatch)
     - The training meta keeps the alternate's target, or the BTB target
       when there is no alternate, beside the provider's.
     - ``test_top_itp`` ``weak_provider``; ``make formal``
       (``a_train_meta`` of the queue proof)
   * - I4
     - A function pointer takes one of eight targets at random. Once T5
       provides, seven misses in eight count as failed allocations, and
       this one branch clears every ITP useful bit every few hundred
       executions.
     - medium
     - A miss provided by T5 neither allocates nor counts.
     - ``test_top_itp`` ``longest_miss``; ``make formal``
       (``a_alloc_not_longest`` of the ITP training proof)
   * - I5
     - With TAGE off and the ITP on, an ITP allocation would step TAGE's
       LFSR, which the enable rule forbids, and a commit allocating in both
       had no order of LFSR use.
     - low to medium
     - The ITP has its own LFSR, stepped once per allocation decision and
       kept over a table flush.
     - ``test_top_itp`` ``own_lfsr``; ``test_model_itp``
   * - P1
     - Fetch misses line P and the queue takes the demand miss. An
       invalidation then frees the waiting entry, or makes the issued one
       stale and drops its fill, so no refill of P ever comes and fetch
       waits forever. A demand miss that merges into a retiring entry, or
       into one whose fill had an error, waits the same way.
     - high (hang)
     - An invalidation frees only waiting entries without a demand flag. A
       stale entry with a demand flag issues again once its stale fill has
       drained. A demand miss never merges into a stale or retiring entry,
       and a fill with an error opens no retiring window.
     - ``test_top_prefetch`` ``review_p1``, ``invalidation``,
       ``fill_errors``; ``make model``; ``make formal``
       (``a_demand_answered`` of the miss-queue proof)
   * - P2
     - Both beats of a prefetched line sit in the skid buffer while the
       cache holds refill ready low, and the cache's invalidation is taken
       between lines. The entry is not stale, because its beats were taken
       from the L2, and the cache installs a line read before the
       invalidation. The cache can also hold ready low on a started line
       until its invalidation is taken, while the queue waits for the line
       to end.
     - high (stale code, deadlock)
     - An invalidation marks stale every entry whose last beat the cache
       has not taken, and stale beats are dropped at the skid buffer's
       output. No first beat is presented after an invalidation was valid,
       and the cache must finish a line it has started.
     - ``test_top_prefetch`` ``review_p2``, ``invalidation``;
       ``make model``; ``make formal`` (``a_stale_hidden``)
   * - P3
     - A probe for P is compared two cycles after it is taken and written a
       cycle later, while fetch's demand miss for P is compared against
       entries that do not yet hold it. Both open entries and the second
       fill refills a line the cache holds. Or a demand merge into a waiting
       prefetch meets a redirect that frees the entry before the demand
       flag is written, and the demand miss is lost.
     - high (duplicate line, lost miss)
     - Every new line is also compared with the line in the write stage. A
       redirect never frees an entry with a demand flag, or one that a
       demand line in the compare or write stage names.
     - ``test_top_prefetch`` ``review_p3``, ``demand_meets_prefetch``;
       ``make formal`` (``a_line_unique``)
   * - P4
     - The block is reset while the L2 holds a fill for ID 0. After reset a
       demand miss for B opens entry 0, and the old fill arrives as B's
       data.
     - medium (silent corruption)
     - The instruction cache and the L2 port share the block's reset, and a
       reset drops every transfer in flight on them. The L2 sends no fill
       for a request taken before the reset.
     - ``test_top_prefetch`` ``review_p4``, ``reset_traffic``
   * - P5
     - The scan probes one line per cycle, and each result takes the
       queue's one compare per cycle, so a demand miss waits with ready low
       for up to about 60 cycles on top of the L2 latency.
     - medium (performance)
     - No probe is sent in the cycle after a demand miss waited, and a
       demand miss enters the queue in any cycle in which no probe response
       arrives, so it waits at most three cycles for the responses already
       in flight.
     - ``test_top_prefetch`` ``review_p5``
   * - Q1
     - A demand miss merges into an issued entry in the cycle an
       invalidation makes it stale. A probe response for the same line,
       compared in the next cycle, sees a stale entry whose demand flag is
       not yet written and opens a second entry. The stale entry later
       issues again, and two requests for one line are live.
     - high (duplicate line)
     - A prefetch line is dropped when it matches the write stage's line,
       whether that stage opens an entry or merges into one.
     - ``test_top_prefetch`` ``murphi_stale_merge``; ``make model``
   * - Q2
     - A stale demand entry whose dropped fill had an error issues again
       with its error flag still set. Its clean refill is installed, but
       the entry frees at once with no retiring window, and a probe taken in
       the install cycle opens a second request for a line the cache holds.
     - high (duplicate line)
     - An entry that issues again clears its error flag with its stale
       flag.
     - ``test_top_prefetch`` ``murphi_reissue_error``; ``make model``
   * - Q3
     - The cache holds a demand miss for L while the last beat of a
       prefetch of L is at the skid buffer's head, and refuses that beat.
       No entry is free, so the miss is never taken and the skid buffer
       never drains.
     - high (deadlock)
     - The cache withdraws a demand miss that has not been taken in the
       cycle it takes a last beat of that line. This is the one exception
       to holding a demand miss until it is taken.
     - ``test_top_prefetch`` ``murphi_miss_withdrawn``; ``make model``
   * - K1
     - A 4-byte call at offset 0 of chunk F and a 4-byte ``jal x0`` at
       offset 0 of chunk B, with the same BTB set and tag, both go to T.
       B's block is predicted from F's way as a call and pushes. Its
       position and target are right, so no redirect comes, and it commits
       as a jump. The stack keeps one entry too many, the positions that
       name B's freed entry read the next block written at that index, and
       the caller's return is mispredicted on every pass.
     - high
     - The fetch request carries the kind and length of its taken
       instruction, the micro-BTB learns them and s2 overrides on them,
       and the backend must redirect a taken instruction whose kind or
       length differs. A commit must agree in kind and length too.
     - ``directed-kind_alias-220``, with every return checked for its
       target; the return stack checked against the correct path's after
       every redirect in every top-level case
   * - K2
     - The request of a taken block ends with an instruction that is not
       taken, and the instruction's fall-through equals the request's next
       PC, for example a conditional branch to the next instruction, or a
       non-branch under another chunk's call way. End offset and next PC
       agree, so a backend that compares only those sends no redirect, and
       the history bit, path step or push of the taken slot stays.
     - high
     - The interface states the backend's whole misprediction test, which
       includes a taken request whose instruction is not taken.
     - ``test_top_bench`` ``test_not_taken_to_fall_through_redirects``
       and ``test_predicted_taken_non_branch_redirects_as_none``
   * - K3
     - Some kind and length differences change no state: an indirect call
       way over a direct call with the same target, a jump over an
       indirect jump, or a length difference of a kind that does not push.
       They still cost a redirect.
     - low (performance)
     - None. The rule stays one compare of the kind and the length,
       because such aliases need the same set, tag, offset and target and
       are rare.
     - ``test_top_bench`` ``test_taken_instruction_must_match_kind_and_length``
       (an indirect call way over a direct call is redirected)
