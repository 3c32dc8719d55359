..
   ============================================================================
   verification.rst : test plan, coverage and proofs
   ============================================================================

###########################################
candlewick-VCE Verification Plan
###########################################

1 Design
========

The block is verified at the top level against a C reference model, in unit
testbenches for the hardest units, by assertion checkers bound into every
unit, by formal proofs at 2 lines and 4 tones and by planted faults. The
reference model and the tests are written from the interface specification.
Every expected value comes from the model, which has a bit-accurate
fixed-point path and a double-precision channel, pilot, noise and impulse
generator.

Every simulation runs with assertions on and from a random initial state.
Line and branch coverage is measured in Verilator, because the event
simulator counts no coverage. The commands that run each step are in the
Makefile, and tools/ names the tools behind them.

2 Testbenches
=============

2.1 Top Level
-------------

The top-level testbench (``dv/tb``) drives the block through its ports only.
Its parts are listed below.

.. table:: Top-level testbench parts

   ================  =================================================================
   Part              Function
   ================  =================================================================
   Stream source     AXI4-Stream master: back to back, full-load pacing of 17.5
                     cycles a beat from each acceptance or at that fixed rate,
                     random gaps, and beats at the latency limits of 34, 49 and 64
                     cycles. Inserts each framing error kind on request
   Stream sink       Egress ready always, random with a set percentage, or long stalls
   APB master        Register accesses, an access cut short by reset
   RAM models        Both SRAMs, two-cycle read, old data on a read of a word written
                     in the same cycle, backdoor peek and load
   Scoreboard        Every egress beat bit-exactly against the model, including the
                     bypass flag and epoch tag, latency per tone, egress watchdog.
                     Reports every coefficient RAM write to the model, which ends
                     each pass at its last commit write
   Model over DPI-C  Expected outputs, register values, RAM images after each epoch,
                     channel generator and residual measure
   Cycle watchdog    Ends a test at its cycle limit (2,000,000 unless the test list
                     sets MAX_CYCLES) with a failure
   ================  =================================================================

The stream source and sink, the APB master, the RAM model and the seeded
random generator are shared with the precoder's testbench and kept once in
``dv/common``. Each testbench sets their beat and sideband types, latency
limits and the settling time of the APB check by parameter. The canceller's
RAM model wraps the shared one and adds the load of the model's initial RAM
image. The coefficient store's unit testbench uses the shared RAM model as
well.

The test list (``dv/tests/tests.txt``) names each run by test, build, simulator
and seed. The builds are the default build, the minimal build, 2 lines with 4
tones (l2t4) and 8 lines (l8).

2.2 Unit Testbenches
--------------------

The units below have testbenches of their own, each with its own reference
written from the specification.

.. table:: Unit testbenches

   =============  ==========================================  ==================================
   Folder         Units                                       Sizes
   =============  ==========================================  ==================================
   front          ingress, FEQ, egress, rounding, primitives  16, 8, 2 lines; 4 lines, 4 tones
   canceller      canceller                                   16, 8, 2 lines; 2 lines, 4 tones
   coef_store     coefficient store                           16 x 2048 to 2 x 4
   ef             error former and monitor                    16, 8, 4, 2 lines
   updater        updater                                     several sizes, tracking and join
   ctrl           register unit and line controller           default, minimal, 4 x 64, 2 x 4
   counters       block counters, wrap at 2^32                default
   model          reference model self-test                   model only
   =============  ==========================================  ==================================

2.3 Checkers
------------

Each unit has a checker module in ``rtl/chk``, bound into it in every
simulation. The checkers hold the concurrent assertions of the handshakes,
FIFOs and invariants. The formal harness's properties are bound into the block
as SVA as well, so they run in every top-level test.

3 Top-Level Tests
=================

The tests are listed below with what each checks beyond the scoreboard, which
checks every egress beat in every test.

.. table:: Top-level tests

   ======================  ================================================================================
   Test                    Checks
   ======================  ================================================================================
   smoke                   Egress equals ingress with every line idle
   reg_access              Reset value of every word, PSLVERR on every hole and unaligned address, strobes,
                           refused values, read-only and write-only registers, host window limits, tone
                           count during a zero fill, scale lock, command errors, W1C, counter clear
   reg_first_cycle         Accesses in the first cycle after resets of 1, 3 and 5 cycles, an access cut
                           short by reset
   identity                Zero coefficients with the FEQ off and on
   random_coef             Random taps and coefficients at every group scale, full-range coefficients
   masked_lines            Masked and TUSER-invalid lines neither contribute nor receive
   full_scale              Full-scale and all-zero inputs, SAT_COUNT and OUTPUT_SAT
   full_scale_gain2        Full-scale inputs with taps of magnitude two, so z uses its guard bit
   malformed               Every framing error kind at a random position, at the first beat and at the
                           last, each followed by well-formed symbols, MALFORMED_COUNT
   tone_count              Tone count changed while a symbol is halfway in
   line_cmd_traffic        Random line commands written mid-symbol under random source gaps
   events_irq              Each event with its enable, W1C with strobes, the interrupt
   reset_traffic           Reset in mid-traffic with a host access busy and a register access in flight,
                           a beat offered in the first cycle after reset
   backpressure            Egress ready at 40 %, long stalls and a 3,000-cycle hold
   random_mixed            Random source and sink modes, commands, framing errors, tone counts
   latency                 Latency at full-load pacing, at the beat limits and back to back (limit 96)
   lane_busy               Lane busy over two full symbols at 143,750 cycles a symbol, source at the
                           fixed full-load rate (limit 90 %)
   update_pass             Three passes with RAM images against the model, a malformed sync symbol moves
                           nothing, an overrunning sync symbol stores nothing
   pass_backpressure       Egress held for 20,000 cycles while a pass runs, the pass completes once
   b2b_pass_host           Source always valid, a pass and host reads and writes still complete
   sync_overrun            Sync periods under 16 refused, back-to-back sync symbols overrun
   sync_overrun_sweep      The first beat of a sync symbol placed from 8 cycles before to 8 after the
                           running pass's last commit write, the overrun against the rule at the
                           ports, RAM images and error buffer after every placement
   tone_raise              Tone count raised with lines in service, added tones zeroed
   mask_converged          A converged line masked for 32 sync symbols, row and column unchanged, residual
                           back at -45 dB after unmasking
   track_perturbed         Tracking from a perturbed start with taps from the direct paths within 1 dB of
                           the double-precision run, then the same start with impulses 20 dB above the
                           clean run's error floor on 10 % of sync symbols within 1 dB of the clean run
   track_near              As track_perturbed, from 98 % of the first-order estimate on 6 tones at scale
                           4 over 96 sync symbols
   reset_mid_pass          Reset while a pass runs, no coefficient write after it, transfers in the first
                           cycle after it
   robust                  Every line joins from zero with taps from the direct paths, then 64 updates.
                           A line that then leaves in disorder is masked within 2 symbols, its fold pass
                           starts at the next fold boundary, and after 16 sync symbols no other line's
                           residual is more than 3 dB above its value before. The run again with
                           impulses 20 dB above the clean run's error floor on 10 % of sync symbols from
                           the JOIN on: final residual within 1 dB of the clean run
   pass_length             Pass length at full load (limit 8 symbols), lane busy while a pass runs
   join_accept_scales      Every line joins from zero with taps from the direct paths at group scales 4
                           and 7, batch length, every record
                           complete before the pass bound of 48, 95 % of pairs at -45 dB after 64
                           updates, estimate and result within 1 dB of the double-precision run,
                           JOIN_DONE
   join_beside             Two lines join beside 14 converged lines in service, their error floor, their
                           residual during the join within 1 dB of its value before, then the accuracy
                           checks above
   join_strong             The same with every coupling at -25 dB
   join_impulse            Two lines join beside 14 with impulses 20 dB above the error floor before the
                           batch on 10 % of the in-service lines' sync symbols of the batch: residual
                           after the join and 64 updates within 1 dB of the run without impulses,
                           batch within its bound. Then impulses 20 dB above the highest in-service
                           error energy of that batch: every impulse row after the gate's seeding
                           refused
   join_collapse           A joiner collapses mid-batch, goes to IDLE without LEAVE_DISORDER, its row and
                           column are cleared, the other joiners complete, refusals until the clear ends
   join_silent             A joiner silent on data symbols completes its join, an active line's collapse
                           on a data symbol is still found
   join_feq_off            JOIN refused while FEQ_EN is 0, nothing pending, accepted after
   join_refusals           JOIN and REJOIN refused while a batch runs, a second JOIN before the boundary
                           joins the same batch, LEAVE of a joiner, a malformed sync symbol in the batch
   collapse_last_tone      A collapse reaching a quarter of the tones on the last tone is masked from the
                           next symbol
   impulse_all_lines       An impulse on every line's sync symbol, no row accepted, every gate average
                           lifted by the margin, no coefficient moved
   cover_cmd_pairs         Two state or two mask commands for one line before a boundary, mask and state
   cover_event_clear       An event raised in the cycle of its W1C clear, the interrupt cycle by cycle
   cover_counter_clear     COUNTER_CLEAR in the boundary cycle in traffic
   cover_cmd_boundary      LINE_CMD access phase two cycles before, one before, at and after a boundary
   cover_scale_activation  TONE_SCALE written in the boundary that activates a line, refused a cycle later
   cover_host_cmd_done     HOST_CMD one cycle before, in and after the cycle its access completes
   cover_error_host_tap    Host tap writes against the error buffer writes of a sync symbol
   cover_host_flight       A host coefficient write to a tone in flight waits until the tone leaves it
   cover_host_uncommitted  A host write to a tone read but not committed by the pass waits for the commit
   cover_commit_race       The first beat of a tone swept across the commit of that tone, at four
                           arrival phases of the sync symbol
   cover_collapse_cmd      LINE_CMD swept across the collapse of its line, checked against FROZEN
   timing_sync_period      SYNC_PERIOD written 4 cycles before to 4 cycles after a first beat's
                           acceptance, the symbol's sync check and fold boundary under the period of
                           its acceptance cycle
   timing_cmd_error        EVENT_STATUS read 2 to 6 cycles after a refused LINE_CMD, CMD_ERROR from
                           the third cycle, irq from the fourth
   fold_after_sync         Fold boundary right behind a sync symbol with accepted rows (indices 64 and
                           72), the sync symbol's pass runs and the fold starts at the next fold boundary
   fold_after_seed_row     Fold boundary 0 to 40 idle cycles behind a sync symbol with no accepted row,
                           the fold starts at that boundary
   fold_pass_end_sweep     A fold boundary's first beat placed from 8 cycles before to 8 after a pass's
                           last commit write, the fold against the rule at the ports
   join_clear_incomplete   A pass that only clears, on a sync symbol whose mask leaves out a joiner with
                           an incomplete record, the joiner stays JOINING until its record is complete
   stream_pause_in_tone    Pauses of 600, 5,000 and 20,000 cycles between beats of one tone
   host_high_words         Host writes and reads of the words at or above W, kept through traffic and a
                           pass
   host_read_write_pass    A host read in the free cycle after a tone, then a host write, while a pass
                           waits for a coefficient read slot
   host_read_loop_pass     HOST_CMD reads back to back for 12 symbols of a source that never pauses
                           while a pass runs, host data, outputs and RAM images against the model
   host_read_loop_full     The same at 2,048 tones and full load until the pass ends, its length
                           within 8 symbols
   host_read_loop_256      HOST_CMD, HOST_STATUS and HOST_RDATA0 loops from a sync symbol's first beat
                           at 256 tones and full load, the pass within 8 symbols, read data against
                           the model's RAM image
   host_read_loop_256_tap  The same loop on a tap RAM word
   host_write_loop_256     The same with host writes, every word checked at the RAM write port
   host_write_long_fill    A host write behind a zero fill of 17,760 words, written after the fill
   tone_count_lower_raise  TONE_COUNT lowered from the 16 in use to 8 and raised to 12 with no boundary
                           between: no zero fill, STATUS bit 0 low, tones 8 to 11 keep their coefficients
   tone_count_fill_stream  TONE_COUNT lowered to 8 and raised to 96 while a 16-tone symbol is halfway in,
                           8-tone symbols during the fill, every fill write only to tones 16 to 95
   tone_count_lower_cycle  TONE_COUNT lowered from 10 to 6, a 6-tone symbol accepted 0 to 4 cycles after
                           the access phase and TONE_COUNT_CUR read in the cycle after it
   tone_count_refill       TONE_COUNT 200 filled and offered over 16 in use, then 150: tones 16 to 149
                           zeroed again while 16-tone symbols run, tones 150 to 199 kept
   latency_commit_meet     A data symbol 0 to 228 idle cycles behind a sync symbol, so that its tone 0
                           meets the commit of tone 0, latency of every tone (limit 96)
   latency_cut_symbol      A symbol cut short without TLAST after tone 4 or 5, the next one at once with
                           beats 1 to 3 back to back, at +17/+35/+52 and at the limits (limit 96)
   join_mask_partial       Two joiners, one leaves after four accepted indices and the other stays
                           outside the line-valid mask until the 48th pass, every entry of its row and
                           column zero or leaving at most a tenth of its coupling's power
   join_mask_late          A joiner outside the mask for the batch's first five sync symbols over old
                           RAM words, every entry of both joiners an estimate within that limit
   join_mask_never         A joiner outside every mask of its batch over old RAM words, every entry
                           zero or within that limit after the 48th pass
   tone_count_batch        TONE_COUNT lowered to 4 for one sync symbol of a batch and raised to 8, the
                           joiners' entries on tones 4 to 7 as good as on tones 0 to 3
   tone_count_dip          TONE_COUNT 4 then 8 around a sync symbol that clears a line, the raise's
                           access phase from 3 cycles before to 2 after the boundary that applies 4,
                           the line's row and column zero on all 8 tones when it becomes ACTIVE
   ======================  ================================================================================

The channel tests (track_perturbed, track_near, mask_converged, robust and the
join acceptance tests) all write the update settings listed with the measured
results of the README, so that every figure there holds for one register
configuration.

``make robust-seeds`` runs robust, and track_perturbed and track_near in the
default and minimal builds, over seeds 1 to 64 and reports the impulse figure
of every seed with the worst and best of each, which the README lists. It
accepts only the listed 1 dB miss, and fails on any other error or a missing
figure. ``make test`` runs seed 1 only.

The test target counts a run as passed when it prints its pass line and no
error. A failing run listed in the known-issues list (``dv/tests``) is counted
as failed and reported, but does not fail the target.

4 Cover Points
==============

The cover points of the test plan are cover properties of the module
``cwk_vce_cover`` (``dv/coverage``), which the coverage builds bind into the
block. They watch the block's ports and the internal signals that decide each
case, so a point is hit only when the case happens in the design. The groups
are listed below.

.. table:: Cover point groups

   ===================  ========================================================================
   Group                Points
   ===================  ========================================================================
   Framing errors       The cause of the first error of a symbol: first beat off tone 0 and
                        group 0, TLAST wrong on a first beat, false sync flag on a first beat,
                        wrong tone, wrong group, early TLAST, missing TLAST, index change, sync
                        change, mask change, false sync flag, symbol cut by a new index, cut
                        inside a tone, error inside a tone
   Line commands        Each op accepted and refused, a command naming no line, refusal with
                        the FEQ off, by line state, while a batch runs, for a line in the clear
                        set, and a LINE_CMD write refused with PSLVERR
   Events               Each of the eight event bits raised, and a rising interrupt
   Requests that meet   Each case of the table of requests that meet in the interface
                        specification, 16 cases in 18 points (a command at and just before a
                        boundary, and two state or two mask commands, are counted apart)
   Refused writes       TONE_COUNT, SYNC_PERIOD, PILOT_SHIFT, PILOT_SEED, HOST_CMD, GATE,
                        TONE_SCALE while locked, a read-only register, an unaligned address
   Traffic              Ingress and egress stalls, egress backpressure during a pass, a tone
                        entering the lanes with the new epoch tag, zero fill during traffic,
                        full-scale and all-zero input beats
   Arithmetic           Output saturation, all four outputs of a beat saturated, FEQ output
                        saturation, group scales 0 and 7
   Robustness           A row refused by the impulse gate, collapse of an active line, a join
                        batch started
   Reset                Reset in mid-traffic and in mid-pass, an APB access and an ingress beat
                        in the first cycle after reset, an access phase waiting across the end
                        of reset
   ===================  ========================================================================

The points hit and missed in the last measurement are listed in Section 5.3.

5 Coverage
==========

5.1 Measure
-----------

The top-level testbench is built once for each of the four configurations,
with Verilator's line coverage, which counts blocks and branches, and with the
cover points. The same build runs the tests of ``make test`` and writes one
coverage file for each Verilator row of the test list. The coverage target
(``make coverage``) waits for those runs, and the test summary then decides
which runs count. A run that passes, or fails only as the known-issues list
says, is merged. A run that fails otherwise is left out and reported, and a run
that ends without a verdict or a coverage file fails the target.

``verilator_coverage`` merges the counted runs and writes the line, branch and
cover point records as lcov files, one for each kind, and the annotated
sources. A short check (``dv/coverage/coverage_check.py``) counts the records
of the design's own sources, ``rtl/*.sv``, so checkers, testbench and formal
harness are left out of the figures. The precoder's sources (``rtl/cwk_pcd*``)
also get figures of their own, which must meet the same limit. A source line
or branch of a module that is instantiated several times, or built in several
configurations, is hit when any instance hit it. A cover point is read from
the records of its label and property lines in ``dv/coverage/cwk_vce_cover.sv``,
or for the precoder in ``cwk_pcd_cover.sv`` and ``cwk_pcd_fb_cover.sv`` of the
same folder, whose exclusions are in ``cwk_pcd_exclusions.vlt``.

The target fails when the lines or the branches are under 90 % in total, when a
cover point is never hit and the known-issues list does not name it (as
cover.LABEL, with its reason), when an exclusion has no reason, or when an
excluded line no longer holds the text its exclusion names. It leaves the
merged database, the lcov files, annotated sources and the cover point counts
in its own build folder.

5.2 Exclusions
--------------

Exclusions are Verilator configuration commands in
``dv/coverage/exclusions.vlt``, each with its reason above it. They are listed
below.

.. table:: Coverage exclusions

   ============================  ==================================================================
   Lines                         Reason
   ============================  ==================================================================
   cwk_vce_regs.sv, low_map      Constant function called only for localparams, so it runs at
                                 elaboration and never in simulation
   cwk_vce_line_ctrl.sv, two     Ops above UNMASK are refused with PSLVERR by the register unit and
   default items                 never reach the line controller
   cwk_vce_store_host.sv,        The host state is reset and only loaded with its three named
   default item                  states
   ============================  ==================================================================

The no-saturation branch of the rounding primitive is elaborated by no
instance, so it has no coverage points and needs no exclusion.

5.3 Results
-----------

``make coverage`` merged the 221 Verilator runs of both blocks' test lists
in the 2-core whole run of the final tree (Section 9.3), the listed known
failures included, and counted source lines and branches under rtl/. The
canceller's RTL has 99.2 % of its lines (1,106 of 1,115) and 99.7 % of its
branches (910 of 913) covered against the limit of 90 %, and all 86 of its
cover points were hit. The precoder's figures are given in the candlewick-PCD
Verification Plan, Section 4.4.

6 Formal Proofs
===============

SymbiYosys proves the block at 2 lines and 4 tones (``make formal``). Every
multiplier output, the rounded canceller outputs and the error energy sums
are cut to free values, and each task also cuts the unit outputs its
properties do not read, which only widens the behaviour covered. The epoch
and progress tasks take the monitor's verdict as a free input, constrained to
a tone count from 1 to 4. Strengthening invariants tie the tracking counters
to the ingress, FEQ, canceller, egress, flight table and commit state, and are
asserted themselves. The progress tasks assert the updater's pass and commit
invariants of the epoch tasks as well, because their induction would otherwise
start from a commit request raised during a burst. Each property is also
written as concurrent SVA and bound into every top-level test. The results
below were measured by ``make formal``.

.. table:: Formal tasks

   ==============  ============  =====  ===========  ==============================================
   Task            Engine        Depth  Holds        Properties
   ==============  ============  =====  ===========  ==============================================
   flight_prove    k-induction   20     every cycle  In-flight set and commit lock
   epoch_prove     k-induction   20     every cycle  Epoch ordering: every tone reads one epoch
   epoch_bmc       BMC           50     50 cycles    Epoch ordering from reset, first commit at cycle 25
   stream_prove    k-induction   4      every cycle  Nothing lost or duplicated, order kept
   stream_bmc      BMC           32     32 cycles    Nothing lost or duplicated, from reset
   progress_prove  k-induction   32     every cycle  A pending commit is granted within 24 cycles
   progress_bmc    BMC           80     80 cycles    Commit within 24 cycles, from reset
   host_bmc        BMC           42     42 cycles    A host access waits only for the holds of
                                                     Host RAM Access and Access Priorities, and
                                                     completes 1 (write) or 4 (read) cycles after
                                                     its slot
   store prove     k-induction   24     every cycle  No commit in flight, exact flight table, lock
                                                     held for the burst, held beat released in time
   store bmc       BMC           40     40 cycles    The same, from reset
   store cover     cover         30     30 cycles    The asserted cases reachable, a commit request
                                                     in the cycle of its tone's flight start among them
   ==============  ============  =====  ===========  ==============================================

The depth of a k-induction task is the length of its induction step, and its
result holds at every depth. A BMC task checks every trace from reset up to
its depth and nothing beyond. The store tasks are the coefficient store's own
proof at 2 lines and 4 tones (``formal/coef_store``).

In the top-level tests at other sizes the commit assertion keeps the proved
bound only at 2 lines and 4 tones. At larger sizes a commit wait depends on
the source's pacing and the pass's free read slots, so there it is a watchdog
of 4,096 cycles. The epoch proof also holds as invariants that no fold pass
starts at 2 lines, because a fold needs two other lines.

A host access has no fixed bound in cycles. A coefficient write waits while
its tone is in flight, while the pass has read the tone and not yet finished
its commit, and while a commit burst or a zero fill takes the write slot
(Interface specification, Sections 5.3 and 9.6). A flight can begin again in
the cycle a commit ends, and software can raise TONE_COUNT again after each
zero fill, so the total wait depends on the source, the pass and software.
progress_bmc with the former fixed bound of 64 cycles failed at step 72 on
such a wait of 66 cycles: a flight of the tone, the pass's read and commit of
it, a new flight that began as the commit ended, a zero fill around two
commit bursts, a third flight and a second zero fill. Every cycle of that
wait is one the specification allows. host_bmc therefore tracks the flights,
pass reads and commits of every tone and the slots taken on each RAM port,
and allows a wait before the access takes its slot only for the holds that
Host RAM Access names: a client ahead of it on the port, its tone in flight or
with a pending commit, its tone read and not yet committed, the pass
requesting a read of its tone and the cycle after, and for a region 0 tap
write with FEQ tracking the window of tones the pass may have read. No slack
cycle is allowed. The access must then complete exactly 1 cycle (write) or 4
cycles (read) after its slot. The pass's read requests on both ports must be
granted in every cycle that the canceller (the ingress on the tap port) leaves,
and a coefficient read request may wait at most W cycles. A host read takes a
slot only in a cycle without a canceller read or a pass read request. The
top-level tests assert the same properties (``a_progress_host``,
``a_progress_host_latency``, ``a_pass_read_free_slot``,
``a_pass_tap_read_free_slot``, ``a_host_read_behind_pass``,
``a_progress_host_pass_read``), and a watchdog catches a host access that
never ends: at most MAX_TONES x W zero-fill writes ahead of it and 16,384
other cycles, not counting the cycles of a read while a pass runs, which
Section 5.3 of the interface specification lets it wait for. host_bmc passed
to depth 42 in 96 seconds of processor time
(``make -f formal/top/formal.mk formal-top-host_bmc``). The deliberate test
fault of the store that also holds a coefficient write for the whole pass,
applied to a copy outside the product, failed the earlier form of host_bmc at
step 12 and has not been run against this form.

The progress tasks take the monitor's verdict as a free input, allowed in any
cycle except while a pass runs and in the cycle it ends. That is the rule the
design keeps, and the block-level checker asserts it in every top-level test
(``a_verdict_after_pass_gap``), so the proofs assume nothing the tests do not
check. The first pass can end in cycle 29, so a second pass can start well
inside the depth of progress_bmc. A task that fails, errors or ends undecided
fails the formal target. On a lightly loaded machine every task passed within 92 seconds
(``make -f formal/top/formal.mk -j 4 formal-top formal-units``), stream_bmc
the longest and host_bmc taking 41 seconds. At a load average near 20 on 8
cores stream_bmc once ran past a limit of 300 seconds, and after the ingress
took the pass flag and epoch with every beat it needed 507 seconds to reach
depth 32, so every task now has a limit of 1,200 seconds. host_bmc took 123
seconds at that load. Each further step of host_bmc costs
more, and depth 47 took 158 seconds on the lightly loaded machine.

7 Mutants
=========

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line faults of the
canceller, drawn with ``shuf`` across the units, half in control logic, each
with its old text, new text and unit. These are deliberate test faults and
never enter the product. ``make mutants`` applies each to a copy of the tree
and runs its unit's test on one build and one seed, or the test named for
the row where that build cannot see it (``dv/mutants/row_tests.tsv``, Section
7.3). Rows 25 and 26 left the table
when the line controller was rewritten and their lines were gone, and rows 31
and 32 were drawn in their place. In the last full run of ``make mutants`` 26
rows were killed by their tests and four survived (rows 4, 22, 23 and 30).
Row 4 now has a test that kills it, and rows 22, 23 and 30 are proved
equivalent to the design. No row is waived.

7.1 Row 4
---------

Row 4 sets the saturation flag in the branch of the rounding primitive that
has no saturation. That branch is elaborated only where the output is wider
than any sum, and no instance in either block has such widths, so no build
elaborates the line. The primitive testbench (``tb_round_sat``) therefore also
instantiates the primitive at widths that select the branch (8-bit value,
4-bit addend, 12-bit output) and checks every input against its reference
rounding. The row's test is that testbench
(``make -f dv/unit/front/front.mk front-primitives-test``), and it kills the
row in the mutated copy (``python3 scripts/mutants.py run --ids 4``).

7.2 Equivalence Proofs
----------------------

Rows 22, 23 and 30 change a reset value, so their lines elaborate differently
in every build. Each is proved by SymbiYosys on a miter that Yosys's own
``miter -equiv`` command builds from the design and from a copy of the unit
with the row applied, in every build size: 2 lines and 4 tones, 8 lines, and
16 lines. The minimal build leaves out joining and FEQ tracking. Of the
units here only the store's host client (row 30) and the updater around the
commit unit (row 22's contract) change with them, so those have a task for
the minimal build as well. The sby files and their harnesses are in
``dv/mutants/equiv``.

Both copies are flattened and their memories mapped to registers. Every
register is then cut into an input, which both copies share, and outputs for
its next value, clock, reset and reset value, which the miter compares like
ports. Only the registers that a row's sby file keeps stay whole: the one the
row changes and those its difference passes through before it is masked. The
cut starts both copies from equal contents and never hides a difference,
because both read the same value and the miter compares what each would
store, but a cut too many can make a proof fail. The kept registers all have
a reset, which is assumed in the first cycle (``cwk_equiv_reset``). PDR then
proves that no compared output ever differs. Its result holds in every cycle
after that reset, so it has no depth.

Row 22 sets the reset value of the commit unit's busy flag, which only an
update result that arrives before the first pass start after reset could
show. The miter takes the commit unit behind an input mask that drops such a
result (``cwk_vce_upd_commit_env``), with the commit buffer compared at its
pins, and every register of the unit kept. Without the mask the 8-line
miter fails at step 3 (run once by hand). The contract tasks prove on the
whole block that no result arrives before that start, with multiplier
outputs and the monitor's verdict and valid as free inputs, which only widens
the behaviour covered. Row 23 keeps the impulse gate's stage 1 registers
(``valid_v1``, ``restart_v1`` and ``qualify_v1``). Row 30's write flag is read
only by the store's host client, so its miter joins the register host window
to that client (``cwk_vce_host_path``) and keeps the window's request, write
and busy flags and the client's state.

Each proof below is a make target of its own and fails unless the sby task
passes, so a counterexample, an error, a time-out (1,800 seconds) or an
undecided proof fails it. ``dv/mutants/equivalent.tsv`` lists the targets,
and ``make mutants`` runs them all. Three more targets run the same flow on
rows that their tests kill and pass only when PDR finds the difference:
``mutant-equiv-control-16`` on the reset value of the store's host done flag
with every register that has a reset kept, and ``mutant-equiv-control-24``
and ``mutant-equiv-control-58`` with the kept registers of rows 23 and 60.
The proof times are those that sby reported in one run of
``make -j2 mutant-equiv``, which took 591 seconds in all at a load average
near 22 on 8 cores. The time of row 4 is its test's wall time at a load
average near 26.

.. table:: Equivalence proofs of the canceller's rows

   ===  =====================================  ================  ================  =========  ====
   Row  Check (make target)                    Tool              Build             Depth      Time
   ===  =====================================  ================  ================  =========  ====
   4    ``-f dv/unit/front/front.mk``          Verilator test    12-bit output of  kills it   32 s
        ``front-primitives-test``                                the primitive
   22   ``mutant-equiv-22-l2t4``               SymbiYosys, PDR   2 lines, 4 tones  unbounded  2 s
   22   ``mutant-equiv-22-l8``                 SymbiYosys, PDR   8 lines           unbounded  10 s
   22   ``mutant-equiv-22-default``            SymbiYosys, PDR   16 lines          unbounded  11 s
   22   ``mutant-equiv-22-contract_l2t4``      SymbiYosys, PDR   2 lines, 4 tones  unbounded  134 s
   22   ``mutant-equiv-22-contract_l8``        SymbiYosys, PDR   8 lines           unbounded  165 s
   22   ``mutant-equiv-22-contract_default``   SymbiYosys, PDR   16 lines          unbounded  219 s
   22   ``mutant-equiv-22-contract_min``       SymbiYosys, PDR   minimal build     unbounded  370 s
   23   ``mutant-equiv-23-l2t4``               SymbiYosys, PDR   2 lines, 4 tones  unbounded  6 s
   23   ``mutant-equiv-23-l8``                 SymbiYosys, PDR   8 lines           unbounded  25 s
   23   ``mutant-equiv-23-default``            SymbiYosys, PDR   16 lines          unbounded  62 s
   30   ``mutant-equiv-30-l2t4``               SymbiYosys, PDR   2 lines, 4 tones  unbounded  6 s
   30   ``mutant-equiv-30-l8``                 SymbiYosys, PDR   8 lines           unbounded  7 s
   30   ``mutant-equiv-30-default``            SymbiYosys, PDR   16 lines          unbounded  7 s
   30   ``mutant-equiv-30-min``                SymbiYosys, PDR   minimal build     unbounded  6 s
   ===  =====================================  ================  ================  =========  ====

7.3 Test Commands
-----------------

Each unit's rows run on the smallest build of its unit test that kills them,
with one seed. A row was moved to a smaller build only after its mutated copy
had been run there (``python3 scripts/mutants.py run --ids N --jobs 1``) and
killed, or, for rows 22, 23 and 30, had survived there as it did in the larger
build, so its proof still answers for it. Row 20 changes the step of the
updater's tap group counter, which at 2 lines holds its only value and never
steps, so the row survives the 2-line builds. It runs on the 16-line minimal
build, the smallest listed build with more than one tap group, and is killed
there by the updater checker's tap read order assertion. The error former's
and the updater's unit testbenches compile their C++ at -O0 (Section 9.2).

The table below gives each command of the canceller's rows with its unmutated
run before and after the move, in CPU time (user plus system). Each was run
alone at a load average of 7 to 17 on 8 cores, with every compile missing the
compiler cache. "Before" is the command and unit makefile of the tree before
the move. Of these, the updater's and the coefficient store's ran in an export
of that tree, and the error former's was its 16-line build and one run, timed
apart. The precoder's commands did not change.

.. table:: Test commands of the canceller's mutant rows

   ==============  =======================================================  ======  =====
   Rows            Test target and variables                                Before  After
   ==============  =======================================================  ======  =====
   1-3, 5-7        ``front-test-l4t4 FRONT_SEEDS=1``                        44 s    37 s
   4               ``front-primitives-test``                                same    same
   8               ``front-test-l2 FRONT_SEEDS=1``                          same    same
   9-12            ``canc-test CANC_BUILDS=l2t4 CANC_SEEDS=1``              56 s    50 s
   13-16           ``coef_store_sim COEF_STORE_RUNS=2x4:1:+cycles=400000``  167 s   21 s
   17, 18, 23, 24  ``ef-test EF_LINES=2 EF_SEEDS=1``                        201 s   46 s
   19, 21, 22      ``upd-test UPD_BUILDS=2.4.1.1 UPD_SEEDS=1``              183 s   74 s
   20              ``upd-test UPD_BUILDS=16.2048.0.0 UPD_SEEDS=1``          183 s   106 s
   27-32           ``ctrl-test CTRL_BUILDS=l2t4 CTRL_SEEDS=1``              63 s    47 s
   ==============  =======================================================  ======  =====

Before the move the rows ran on the largest build of each unit test (16
lines, 2,048 tones), and the coefficient store's rows ran its whole unit test.
Every row of the table was then run once on its new command, one at a time,
with the compiler cache filled by the unmutated run. Each was killed, but for
rows 22, 23 and 30, which survived. A row took 8 to 14 s of CPU time on the
front-end, canceller, coefficient store and line controller commands, 22 to
36 s on the error former's, 34 s (row 20) and 54 to 57 s on the updater's.

Each test command first runs once in an unmutated copy of the tree, and it
must pass there. Its time T, taken in the same run, sets the wall-clock limit
of every row that uses the command to 4T + 600 s, so a loaded machine does
not end a row. A row that reaches its limit fails ``make mutants`` and is
never counted as a kill. A mutant that hangs the design is caught well before
that by its testbench's cycle watchdog or fixed run length, which is a kill.
At the limit the row's whole process group is ended, so no make or compiler
outlives the row's copy. Commands that differ only in the tests they run
first share one unmutated run. ``make -n mutants`` prints the commands and
runs nothing.

8 Not Yet Covered
=================

The cover point c_meet_commit_race_first_beat watches a commit request that
is taken as pending in the cycle its tone's first beat passes the checks. The
earlier form, a pending commit in the cycle of that flight start, cannot
happen, because a pending commit holds the beat at the ingress. It is hit in
all four arrival phases of cover_commit_race. The line and branch points
never hit are marked in the annotated sources that ``make coverage`` leaves in
its build folder (9 lines and 3 branches in the last run).

9 Per-Landing Run
=================

``.ci/run`` installs the packages it lacks (ccache among them) and runs one
make over every part (``make -k test coverage formal mutants lint elab``), on
as many jobs as ``nproc`` gives. Each configuration of each top-level
testbench is built once, with coverage for the canceller, and Verilator's
split C++ is compiled at -O1 by a make that shares the same job slots. Every
unit test, top-level run, mutant row, equivalence proof and formal task is a
target of its own. Where a run makes the canceller's testbench builds, the
other parts wait for them.

Every task of the two top-level testbenches' test modules carries Verilator's
``no_inline_task`` metacomment, so each test and each helper is a C++
function of its own. Inlined, they made one function of about 264,000 lines
in the default build, which the compiler could only build alone and which
took the first 17 to 20 minutes of a run. Verilator's makefiles compile
through ccache, with the cache in ``build/ccache``, so a mutant's copy and
its unmutated reference run compile only the files that differ.

A further block joins the run through a make fragment named in
``BLOCK_FRAGMENTS``. It appends its targets to ``LINT_TARGETS``,
``ELAB_TARGETS``, ``MUTANT_VERDICTS`` and ``FORMAL_TARGETS``, its test logs
to ``TEST_ENTRIES`` (as id:log), and its Verilator runs to ``COV_ENTRIES``,
with their coverage files in the coverage data folder.

9.1 Targets
-----------

A whole run of ``.ci/run`` on the final tree, with nothing else running, must
take at most 30 minutes on 8 cores and at most 75 minutes on 2 cores
(``taskset -c 0,1``). A landing may take 120 minutes.

9.2 Measured Parts
------------------

The builds below were measured one at a time on the 8-core machine while
other work ran beside them, at the load averages given, so every figure is an
upper bound. CPU time is user plus system time and depends far less on the
load than the wall-clock time.

.. table:: Default top-level testbench build

   ===========================  ============================  =====  ========  ========
   Build                        Jobs                          Load   Wall      CPU
   ===========================  ============================  =====  ========  ========
   Test tasks in line, -Os      ``make -j1``                  20-27  2,265 s   1,348 s
   Out of line, -O1, no cache   ``taskset -c 0,1 make -j2``   19     179 s     171 s
   Out of line, -O1, no cache   ``taskset -c 0,1 make -j2``   7-8    137 s     141 s
   The same, cache filled       ``taskset -c 0,1 make -j2``   18     15 s      14 s
   ===========================  ============================  =====  ========  ========

Each figure is ``make build/tb/vl_default/Vtb`` from a clean build folder,
the first in an export of the earlier tree.
Verilator's output fell from 29.0 MB in 28 files, one of them 20.6 MB, to
11.5 MB in 31 files of at most 2.2 MB. With the cache filled every one of the
39 compiles was a hit. The precoder's 64-tone build
(``make -f dv/pcd/pcd.mk build/pcd/vl_t64/Vtb``, no cache) was measured the
same way.

.. table:: Precoder 64-tone testbench build

   ===========================  ==========================  =====  ========  ========
   Build                        Jobs                        Load   Wall      CPU
   ===========================  ==========================  =====  ========  ========
   Test tasks in line, -Os      ``taskset -c 0,1``, 2 jobs  20     391 s     353 s
   Out of line, -O1             ``taskset -c 0,1``, 2 jobs  20     91 s      82 s
   ===========================  ==========================  =====  ========  ========

A mutant row's copy shares the cache with its unmutated reference run. For
row 8 (``make build/mutants/8.verdict``, at a load of 18 to 21) the reference
run took 45 s, the row was killed, and 15 of the 26 compiles of the two runs
were cache hits.

The C++ optimization level was chosen on one Verilator output of the
out-of-line default build, compiled by its own makefile
(``make -j1 -f Vtb.mk OPT_FAST=-O1``, and so on) at loads of 19 to 27. Three
of its tests (random_coef, lane_busy and reset_traffic, seed 1) were run on
each binary.

.. table:: C++ optimization level of the testbench builds

   =====  =============  ==============
   Level  Compile CPU    Three runs CPU
   =====  =============  ==============
   -O0    118 s          141 s for random_coef alone
   -O1    160 s          89 s
   -Os    171 s (-j2)    93 s
   -O2    216 s          85 s
   =====  =============  ==============

-O0 makes the runs six times slower. -O1 compiles faster than Verilator's
default of -Os and runs no slower, and -O2 saves about 4 % of run time for
35 % more compile time, a difference within the noise of a loaded machine.

The unit testbenches take far longer to build than to run. At Verilator's
default of -Os the error former's 16-line build took 200 s of CPU time and its
run under 1 s, and the updater's 2-line, 4-tone build about 130 s for a run of
0.3 s. Their makefiles therefore compile the C++ at -O0, as the canceller's
and the line controller's already did. The runs then take about five times as
long (72 s instead of 15 s for the updater's 16-line first seed). The
updater's 16-line builds about break even, and its small builds and every
build of the error former save half or more. The table below gives both unit
tests whole (``ef-test`` and ``upd-test``), each run alone with every compile
missing the compiler cache, at a load average of 7 to 17 on 8 cores. The
summaries that both testbenches print were the same at both levels. The error
former's -Os figure is its four builds and one run of each, timed apart.

.. table:: Unit tests by C++ optimization level, CPU time

   ============================================  =======  =======
   Unit test                                     -Os      -O0
   ============================================  =======  =======
   Error former and monitor, 4 builds, 12 runs   446 s    183 s
   Updater, 5 builds, 15 runs                    545 s    508 s
   ============================================  =======  =======

With the tasks out of line, the 53 default-build runs of the test list, run
on the -Os binary one by one with the plusargs that ``make test`` gives, had
the same results as before: 50 passed, and join_strong (seeds 1 and 2) and
join_impulse failed as the known-issues list records, with the same figures.
The 44 runs of the min, l2t4 and l8 builds, made and run by ``make -j2``
with their log targets, passed but for the 8-line sync_overrun run, which
failed as the known-issues list records. That make took 627 s of wall time
and 722 s of CPU time for the three builds and the 44 runs, at a load near
20. All 61 Verilator runs of the precoder's four builds passed
(``make -f dv/pcd/pcd.mk`` with their log targets).

9.3 Whole Runs
--------------

Each run below was made of the final sources, before its figures were entered
here, with nothing else running, in a fresh clone with an empty HOME and an
empty compiler cache. Both runs meet their aims. The CPU time of the 2-core
run was not measured.

.. table:: Whole per-landing run times

   ==================  ========  ============  ========
   Cores               Wall      CPU           Aim
   ==================  ========  ============  ========
   8                   718 s     5,576 s       1,800 s
   2 (taskset 0,1)     2,852 s   not measured  4,500 s
   ==================  ========  ============  ========

In both runs ``make test`` ended with 255 passed and 7 failed, the seven being
listed known failures (robust, track_perturbed and track_near in the default
and minimal builds, join_strong seeds 1 and 2). Every formal task passed and
``make mutants`` gave 60 passed and 0 failed. Coverage, lint and elaboration
passed too.
