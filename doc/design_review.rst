..
   ============================================================================
   design_review.rst : review findings and their coverage
   ============================================================================

##############################
candlewick-VCE Design Review
##############################

1 Findings
==========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later by a second reading of the plan.
Each finding below gives the failing case, its severity, the fix taken into the
specification, and the test or run that covers it. A test named as planned has
not yet been written. Case S7 was found by the reference model while the
robustness target was measured. Case J1 was found by the top-level join
acceptance test. Cases L1 to L7 come from the review of the leave fold
(interface Section 8.8), which was added after the other line's residual was
found to rise 15.35 dB after a disorderly leave. Cases J2, T1 and T2 come
from the code review of the landed design, case T3 from the top-level test
sync_overrun in the 8-line build, and case T4 from the host progress proof.
Cases D1 to D7 were found by tests at the block's ports, judged against the
requirements and the specification. Cases V1 to V9 come from the review of
the rules that D1 to D6 changed (the port hold of first beats, the tone count,
the fold start and the batch completion), by a reviewer who had only the
requirements and the plan. Cases W1 to W9 come from the same kind of review
of the rules that mended V1, V2, V5 and V6, and case W3 was then confirmed by
a test at the ports. Those whose fix reads none are in the known-issues list
or are stated by the specification as the block's behaviour.

.. table:: Review findings

   =====  =========  ============================================================  ============================================================  ============================================================
   Id     Severity   Failing case                                                  Fix                                                           Test or run
   =====  =========  ============================================================  ============================================================  ============================================================
   R1     Serious    A masked active line is tracked open-loop, so its column      Effective and joining sets are latched with the sync errors,  Top-level test mask_converged: row and column unchanged
                     drifts while masked                                           and only pairs of effective lines move                        after 32 masked sync symbols, all pairs back at -45 dB after
                                                                                                                                                 16 updates
   R2     Serious    A joining line that collapses hangs the batch, and a rejoin   A leaving joiner goes to IDLE, leaves the batch and has its   Updater and line controller unit tests of batches and
                     applies partial sums                                          row and column cleared in the next pass                       clears; top-level test join_collapse
   R3     Serious    Column estimates are taken from errors clipped at the         Rows are stored with the joining clip during a batch and      Error former unit test of the batch clip, updater unit test
                     tracking level                                                clipped again to the tracking level for tracked entries       of the second clip; join accuracy in the model self-test
   R4     Serious    The join is written with the wrong sign and the steps ignore  Join writes the negated sum shifted by PILOT_SHIFT and s,     Updater unit test at every group scale. Top-level test
                     the group scale                                               the step is a signed shift by exponent, power and s           join_accept_scales at scales 4 and 7
   R5     Serious    In-service tracking absorbs the joiners' pilots               Active-pair steps take BATCH_SHIFT while a batch runs         Updater unit test with the batch flag. Top-level test
                                                                                                                                                 join_beside: in-service rise 0.24 dB
   R6     Serious    Lanes that wait for a whole tone miss the latency limit       Input-group-major lanes, each beat applied as it arrives      Top-level test latency, back to back and at full-load pacing
   R7     Serious    Updater, host and commits starve when the lanes never pause   One free RAM slot after every tone, and a pending commit      Top-level test b2b_pass_host, coefficient store formal proof
                                                                                   holds back its tone's first beat                              of the held beat's release
   R8     Serious    A short sync period aliases the Walsh indices                 Sync period of at least 16 symbols, shorter refused with      Top-level test sync_overrun: refusals and overruns moving no
                                                                                   PSLVERR                                                       coefficient
   R9     Minor      A commit can wait on egress                                   Egress backpressure stops admission at the ingress, so the    Top-level test pass_backpressure
                                                                                   lanes never wait and a pass is not held by egress
   R10    Minor      A join never sets the joining line's FEQ taps                 JOIN is refused while the FEQ is disabled                     Line controller unit test, top-level test join_feq_off
   R11    Minor      A saturated FEQ output spreads error to other lines           z carries one guard bit, only the output saturates            Top-level test full_scale_gain2
   R12    Minor      Raising the tone count uses coefficients never written        The added tones are zeroed before the new count applies       Top-level test tone_raise, coefficient store unit test
   R13    Minor      A joiner silent on data symbols is taken as collapsed         Joining lines are judged on sync symbols only                 Monitor unit test, top-level test join_silent
   R14    Minor      A collapse on the last tones misses the next symbol's mask    The next symbol waits until the collapse counts are final     Monitor unit test of a crossing on the last tone, top-level
                                                                                                                                                 tests robust and collapse_last_tone
   R15    Minor      The pass length was optimistic                                Tap words of a commit written in parallel                     Top-level test pass_length: 5.98 symbols
   S1     Serious    A line that drops out of a join batch blocks the batch or     A line that has left the batch is left out of the completion  Updater unit test of the completing pass; model self-test.
                     later rejoins with raw sums                                   test and its partial sums are zeroed. A JOINING line outside  Top-level tests join_collapse and join_clear_incomplete
                                                                                   the symbol's sets still needs a full record
   S2     Serious    REJOIN after an aborted join applies partial sums to the in-  REJOIN is refused while a line's clear is pending, and a      Line controller unit test of the refusal, updater unit test
                     service lines                                                 pending clear starts a pass without an accepted sync          of clear-only passes; top-level test join_collapse
   S3     Serious    An impulse on the first sync symbol after a restart seeds     After a restart the average is seeded with the lowest of the  Monitor unit test of an impulse on the first symbol after a
                     the gate's average and holds the gate open                    first three energies, and no row is accepted before           restart
   S4     Serious    A tone cut short while its commit is pending never leaves     A tone also leaves flight when the canceller abandons it on   Canceller unit test of abort markers, top-level test
                     flight, so traffic stops                                      the abort marker                                              malformed
   S5     Serious    A commit between a tone's acceptance and its first tap read   A tone enters flight and takes its tag in the cycle its       Coefficient store unit test of a commit racing a flight
                     mixes epochs                                                  first beat passes the checks, the cycle of its tap read       start, whole-block formal flight proof
   S6     Minor      Beats accepted at 0, 57, 58 and 59 leave after 119 cycles     The latency limit holds when beats 1 to 3 are accepted at     Top-level test latency with beats at the per-beat limits: 95
                                                                                   most 34, 49 and 64 cycles after beat 0                        cycles
   S7     Minor      A linear gate average is lifted about 11 dB by one impulse    The gate keeps its average in the log2 domain                 Monitor unit test of the falling floor, top-level test
                     accepted while the floor still falls, after which 20 dB                                                                     robust
                     impulses pass
   J1     Serious    A join batch never completes when the impulse gate refuses    A batch completes at its 48th pass at the latest, and the     Top-level test join_strong (seed 1), updater unit test of
                     an in-service row on every odd Walsh index, and JOIN and      joining entries of incomplete rows are zeroed                 the pass bound
                     REJOIN stay refused
   J2     Serious    While lines join, their uncancelled pilots make an in-        A refused row that does not complete a persistence run lifts  Top-level tests join_strong (seeds 1 and 2) and
                     service row's error energy depend on the Walsh index, and     the line's average by MARGIN, as its energy entered clipped   join_impulse, monitor unit test against its own gate
                     with strong couplings the gate refuses the row on every       to the threshold. The average follows an alternating rise of  reference
                     other index for the whole batch                               up to about 22.5 dB, and an impulse on 10 % of sync symbols
                                                                                   lifts it by about 0.7 dB
   L1     Serious    The line and set of a fold depend on the cycle in which the   A fold starts only at a fold boundary, at symbol offsets in   Model self-test of fold boundaries, line controller unit
                     previous pass ended, which the reference model cannot see     the sync period that are nonzero multiples of 8               test; top-level test robust
   L2     Serious    A fold started at a sync boundary, or one that runs into the  With consecutive indices fold boundaries lie 8 or more        Model self-test of fold boundaries at sync periods 16 and
                     next sync symbol, makes that sync symbol overrun              symbols from every sync symbol. A fold is taken only when a   256; line controller unit test; top-level tests
                                                                                   sync symbol in its place would not overrun, and only after    fold_after_sync and fold_after_seed_row
                                                                                   the verdicts on their way
   L3     Minor      The leave changes each remaining line's direct gain by the    None in the fold, which writes no tap. FEQ tracking removes   None
                     product of its entries with the leaving line                  the error, and the specification states it
   L4     Minor      A FROZEN line left out of the fold rejoins 14 dB worse than   FROZEN lines are folded with the ACTIVE ones                  Model self-test of a FROZEN line inside the fold set;
                     the lines that were folded                                                                                                  updater unit test
   L5     Minor      JOIN or REJOIN of a line waiting for its fold cancels the     JOIN and REJOIN of a line in the fold set or being folded     Model self-test; line controller unit test of the refusal
                     fold, and the in-service lines stay about 14 dB worse         are refused with CMD_ERROR
   L6     Minor      REJOIN after a fold leaves second-order errors on every line  None. Tracking removes them, and the specification states     None
                     of about -40 dB                                               it. An unfold pass was judged not worth its control logic
   L7     Minor      A fold with fewer than two other lines changes nothing but    Such a fold runs no pass and the line leaves the fold set     Model self-test of a fold with one other line
                     still runs a pass
   T1     Minor      A SYNC_PERIOD write in a boundary cycle is seen by the line   Every beat takes SYNC_LOG2 at its acceptance, and the value   Top-level test timing_sync_period: the write swept from 4
                     controller at once and by the ingress a cycle later, so a     of the first beat holds for the whole symbol in every unit    cycles before to 4 after the first beat's acceptance, the
                     symbol can pass as a sync symbol and still be taken as a                                                                    symbol well formed and folded under the new period only
                     fold boundary
   T2     Minor      The boundary on an idle block follows the first beat by 1 to  The lanes-free flag is a level that drops only on an          Top-level tests timing_cmd_error (reads set up 2 to 6 cycles
                     8 cycles with the arrival cycle modulo 8, and the CMD_ERROR   admission, so the boundary is the cycle after acceptance.     after the command) and the cover tests, which check the
                     delay is not stated, so tests and software cannot aim at a    The specification states both delays                          boundary at one cycle after acceptance
                     boundary
   T3     Serious    A sync symbol overran when a pass still ran as its first      The overrun is fixed by the cycle the symbol's first beat is  Top-level tests sync_overrun and sync_overrun_sweep (first
                     result reached the error former, a cycle that no port shows,  accepted against the cycle of the pass's last commit write.   beat from 8 cycles before to 8 after the last commit write)
                     so the reference model could take the second pass from        The beat carries the pass state from the port, and the flag   in the default, min and 8-line builds; block-level assertion
                     another sync symbol than the design                           holds until the first result. The error buffer is never       that no error write meets a running pass
                                                                                   written while a pass runs, and a finished batch acts by the
                                                                                   same port cycle
   T4     Minor      A host coefficient write waits while the pass requests a      The specification names that hold, its bound of W + 1 cycles  Formal task host_bmc to depth 42; assertion a_progress_host
                     read of its tone that the canceller's reads delay, a hold     and the fixed latency of every host access, and the proof     in every top-level test
                     the specification did not name, so the progress proof and     and the assertion allow no other wait
                     assertion had to allow slack cycles
   D1     Serious    A TONE_COUNT lowered and then raised before a boundary        A fill starts only above the count in use, the count the      Top-level tests tone_count_lower_raise,
                     zero-fills tones the symbol in use still reads, and a fill    last boundary applied, and TONE_COUNT_CUR holds the lower     tone_count_fill_stream and tone_count_refill; coefficient
                     can meet a tone entering flight part-way through its words    count while a fill over a higher offered count runs           store unit test; assertions a_fill_tone_idle and
                                                                                                                                                 a_fill_tone_unused
   D2     Serious    A fold boundary right behind a sync symbol (indices need not  A fold is taken exactly when a sync symbol accepted in the    Top-level tests fold_after_sync, fold_after_seed_row and
                     be consecutive) starts the fold before the sync symbol's      boundary's first-beat cycle would not overrun, decided after  fold_pass_end_sweep; line controller unit test; assertion
                     verdict, and the sync symbol's pass is lost                   the verdict window                                            a_fold_start_idle
   D3     Serious    A tone's first beat accepted while a commit of its tone is    The beat is held at the port while the commit is pending,     Top-level test latency_commit_meet; ingress checker
                     pending waits inside the block for the commit, 118 cycles     and a commit requested for an accepted first beat waits for   assertions; formal progress tasks
                     from acceptance to egress                                     that tone instead
   D4     Serious    A first beat that cuts short a symbol without TLAST is        After a tone's last beat inside a symbol the port looks at    Top-level test latency_cut_symbol
                     accepted and then waits for the cut symbol's collapse         the next beat before accepting it, and a cutting beat waits
                     counts, 108 cycles                                            at the port as behind TLAST. A cut inside a tone is still
                                                                                   accepted first (known issue latency-cut-inside-tone)
   D5     Serious    A lowered TONE_COUNT reaches the boundary two cycles after    Every boundary applies the count that TONE_COUNT_CUR showed   Top-level test tone_count_lower_cycle
                     TONE_COUNT_CUR shows it, so a symbol right behind the write   in the cycle before it
                     is taken with the old count and found malformed
   D6     Serious    A pass that only clears completes a join batch whose joiner,  A line still JOINING at the end of the sync symbol counts     Top-level test join_clear_incomplete; updater unit test
                     left out of the line-valid mask, has an incomplete record     only with a full record                                       batch variant 4; model self-test
   D7     Minor      Four checker assertions stop the block on legal input: a      Each assertion counts only the waits the specification        Top-level tests stream_pause_in_tone, host_high_words,
                     pause inside a tone, a host write to words at or above W, a   allows, and Sections 5.1, 5.3, 9.3 and 9.6 name them          host_read_write_pass and host_write_long_fill; formal task
                     pass read behind a host read, a host write behind a long                                                                    host_bmc
                     zero fill
   V1     Serious    A joiner whose line-valid bit is clear on the first sync      A sync symbol adds to the records only when its line-valid    Top-level test join_mask_late; updater unit test batch
                     symbols of its batch starts its column from a record that     mask holds every JOINING line, so every sum starts from zero  variants; updater checker a_join_short_zeroed
                     other rows already hold, so its entries begin from stale RAM  over the same sync symbols
                     and miss a Walsh index
   V2     Serious    A joiner outside the line-valid mask for the whole batch is   A completing pass zeroes every entry against a JOINING line   Top-level tests join_mask_never and join_mask_partial;
                     made ACTIVE at the 48th pass with its row and column as they  whose row record is not complete, also in rows that took no   updater unit test; assertion a_join_short_zeroed
                     were in RAM                                                   part in the batch
   V3     Serious    A beat that cuts a symbol short inside a tone is accepted     None in this change. Known issue latency-cut-inside-tone      None
                     before the port can see it, and its tone can wait for a
                     commit of tone 0 inside the block
   V4     Minor      A commit request in the cycle a first beat of its tone is     Does not hold: the commit hold is driven by the handshake     Formal progress tasks; top-level test latency_commit_meet
                     accepted could make the beat wait inside for the commit       itself in that cycle. The design description says so
   V5     Serious    With the host ahead of the update pass on the coefficient     The update pass ranks ahead of host reads on both read        Top-level tests host_read_loop_256 (6.01 symbols),
                     read port, a loop of host reads takes every free slot and     ports, and a host read waits for the pass                     host_read_loop_256_tap, host_write_loop_256 and
                     holds a pass past 8 symbols                                                                                                 host_read_loop_full (5.98 symbols); coefficient store unit
                                                                                                                                                 test; formal task host_bmc
   V6     Serious    A TONE_COUNT lowered and raised while a join batch runs       An adding pass of another tone count than the batch's last    Top-level test tone_count_batch; updater unit test with
                     zero-fills the upper tones' partial sums, which then          one, or after a zero fill, restarts the estimates             random tone counts and fills
                     complete from part of the Walsh period
   V7     Minor      A batch whose sync symbols start no pass, because the         None in this change. Known issue join-bound-no-pass           None
                     joining set changes on every one, never reaches its 48-pass
                     bound
   V8     Minor      At a sync period of 16 symbols a fold pass, 11.8 symbols      None in this change. Known issue fold-overruns-sync           None
                     long at full load, makes the next sync symbol overrun
   V9     Minor      Whether a tone added by a raised count ends at zero or with   Does not hold: the fill waits for every tone the running      None (read from the RTL)
                     a pass's update depends on slot timing                        pass has not yet committed, so an added tone ends at zero.
                                                                                   Section 11 states it
   W1     Serious    A restart of the estimates at the boundary that changes the   The restart is decided at each adding pass, in pass order,    Updater unit test with random tone counts and fills;
                     tone count misses a pass whose verdict is still on its way,   against the tone count of the batch's last adding pass and    top-level test tone_count_batch
                     which then adds its index to records of another tone count    any zero fill since
   W2     Minor      A joiner's row keeps summing against a line that left the     None. Section 8.7 states what a line that becomes ACTIVE      None
                     batch, and REJOIN of that line would apply the partial sum    holds against the lines ACTIVE at the batch's end, and
                                                                                   REJOIN takes the RAM words by rule (Section 7.2)
   W3     Serious    A TONE_COUNT raise whose access phase lies in the cycle       The fill is decided against the count in use after a          Top-level test tone_count_dip, the access phase swept from 3
                     before a boundary that applies a lower count runs no zero     boundary in the cycle after the access phase                  cycles before to 2 after the boundary, minimal and default
                     fill, so a line cleared by that symbol's pass keeps old                                                                     builds
                     words on the upper tones and becomes ACTIVE with them
   W4     Serious    A joiner whose line-valid bit changes on every sync symbol    None. The restart keeps the 48-pass count from the batch      None
                     keeps its batch running without a pass, and tracking stops    start. Known issue join-bound-no-pass
   W5     Minor      A boundary that both activates a completed batch and applies  None needed once the restart is decided per pass: the         None (text only)
                     a changed tone count had no stated order                      completing pass decides the batch
   W6     Minor      The completion zero also clears the entries of FROZEN and     Section 8.7 states it. A REJOIN then starts those entries     Top-level tests join_collapse, join_refusals and
                     IDLE lines against the joiners, against "coefficients kept"   from zero                                                     join_clear_incomplete against the model
   W7     Minor      A host read can now wait for a whole pass, and the            Sections 5.3, 9.6 and 10 state the wait. The host watchdog    Top-level test host_read_loop_full (860,212-cycle wait);
                     specification, plan and watchdog still described the old      leaves out a read's cycles while a pass runs                  formal task host_bmc
                     order
   W8     Minor      One joiner left out of every mask holds every joiner of its   Section 8.7 names LEAVE of that line as the remedy            None (text only)
                     batch until the 48th pass
   W9     Minor      Section 6 said a malformed symbol never starts a pass, while  Section 6 names the clearing pass                             None (text only)
                     Section 7.4 lets it start a clearing pass
   =====  =========  ============================================================  ============================================================  ============================================================

2 Rules from the Second Review
==============================

The rules below came from the second reading of the plan and are part of the
specification (interface Sections 7.4, 8.3 and 8.7).

- A line that has left the batch is left out of the batch's completion test,
  and its partial sums are zeroed in the completing pass, so it returns with
  no partial sums. A JOINING line outside the completing sync symbol's sets is
  still counted.
- REJOIN and JOIN are refused with CMD_ERROR while a line's row and column
  clear is pending, and a pending clear starts a pass even without an accepted
  sync symbol.
- After the gate averages restart, each line's average is seeded with the
  lowest of its first three sync-symbol energies, and none of its rows is
  accepted until the average is seeded.

3 Precoder Findings
===================

The precoder plan was reviewed before design work by a reviewer who had only
the requirements and the plan. Cases P1 to P5 are that review's findings. Case
Q1 came up while the ingress was built, when a beat that starts a new symbol
cuts a tone that is still open.

.. table:: Precoder review findings

   =====  =========  ============================================================  ============================================================  ============================================================
   Id     Severity   Failing case                                                  Fix                                                           Test or run
   =====  =========  ============================================================  ============================================================  ============================================================
   P1     Serious    A framing error inside a tone leaves its context waiting for  The tone in progress at the first error is aborted. Its       Top-level test frame_in_flight: the error at every beat
                     beats that never come, so the context, the egress order and   context, v buffer and in-flight entry are freed, and its      position of a tone in flight with a packet pending for it,
                     the in-flight entry are held and both streams stop            admitted beats leave unprecoded ahead of the later beats      at 16, 8 and 2 lines; formal no-loss proof of the store
   P2     Serious    The next symbol's effective set and linear flag are applied   Each tone carries its own effective set and linear flag,      Top-level tests line_boundary, line_full_load and
                     to the last tones of the previous symbol still in the         fixed at admission, through the context and the v buffer to   sync_after_data back to back, bit-exact against the model
                     pipeline                                                      the feedforward
   P3     Minor      One staging RAM cannot feed a 60-cycle commit, so a commit    Two staging RAMs, header and B words beside P words, read in  Top-level test commit_hold: commit length and the hold of
                     takes 97 cycles and holds the tone's first beat that long     parallel                                                      the tone's first beat
   P4     Minor      The reset text held every RAM enable low until the fill       Enables, stream readies, PREADY and irq are low until the     Top-level test reg_first_cycle: an APB access in the first
                     ended, which forbids the fill, and contradicted itself on     reset synchronizer releases, then PREADY works, the fill      cycle after reset and a beat offered throughout the fill
                     PREADY                                                        writes and both stream slaves wait for its end
   P5     Minor      Within 1 dB of a double-precision precoder could never pass   The reference is a double-precision precoder with the same    Top-level test accuracy at bit loadings 2 to 15
                     on a noiseless channel                                        quantized coefficients that rounds only its output
   Q1     Minor      A beat of tone 0 with a new index that cuts an open tone is   The beat is taken into a one-beat holding entry, the open     Top-level tests malformed and frame_in_flight restart inside
                     accepted by a registered ready before the abort, while the    tone is aborted, and the beat is admitted from the entry      a tone. A packet for tone 0 committed while the beat is held
                     block cannot yet admit it                                     under the usual checks, so it uses the set committed before   has no test (known issue pcd-held-restart-set)
                                                                                   its admission
   =====  =========  ============================================================  ============================================================  ============================================================
