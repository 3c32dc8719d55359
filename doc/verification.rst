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
                     cycles a beat, random gaps, and beats at the latency limits of
                     34, 49 and 64 cycles. Inserts each framing error kind on request
   Stream sink       Egress ready always, random with a set percentage, or long stalls
   APB master        Register accesses, an access cut short by reset
   RAM models        Both SRAMs, two-cycle read, old data on a read of a word written
                     in the same cycle, backdoor peek and load
   Scoreboard        Every egress beat bit-exactly against the model, including the
                     bypass flag and epoch tag, latency per tone, egress watchdog
   Model over DPI-C  Expected outputs, register values, RAM images after each epoch,
                     channel generator and residual measure
   Cycle watchdog    Ends a test at its cycle limit (2,000,000 unless the test list
                     sets MAX_CYCLES) with a failure
   ================  =================================================================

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

   ==================  ================================================================================
   Test                Checks
   ==================  ================================================================================
   smoke               Egress equals ingress with every line idle
   reg_access          Reset value of every word, PSLVERR on every hole and unaligned address, strobes,
                       refused values, read-only and write-only registers, host window limits, tone
                       count during a zero fill, scale lock, command errors, W1C, counter clear
   reg_first_cycle     Accesses in the first cycle after resets of 1, 3 and 5 cycles, an access cut
                       short by reset
   identity            Zero coefficients with the FEQ off and on
   random_coef         Random taps and coefficients at every group scale, full-range coefficients
   masked_lines        Masked and TUSER-invalid lines neither contribute nor receive
   full_scale          Full-scale and all-zero inputs, SAT_COUNT and OUTPUT_SAT
   full_scale_gain2    Full-scale inputs with taps of magnitude two, so z uses its guard bit
   malformed           Every framing error kind at a random position, at the first beat and at the
                       last, each followed by well-formed symbols, MALFORMED_COUNT
   tone_count          Tone count changed while a symbol is halfway in
   line_cmd_traffic    Random line commands written mid-symbol under random source gaps
   events_irq          Each event with its enable, W1C with strobes, the interrupt
   reset_traffic       Reset in mid-traffic with a host access busy and a register access in flight,
                       a beat offered in the first cycle after reset
   backpressure        Egress ready at 40 %, long stalls and a 3,000-cycle hold
   random_mixed        Random source and sink modes, commands, framing errors, tone counts
   latency             Latency at full-load pacing, at the beat limits and back to back (limit 96)
   lane_busy           Lane busy over two full symbols at 143,750 cycles a symbol (limit 90 %)
   update_pass         Three passes with RAM images against the model, a malformed sync symbol moves
                       nothing, an overrunning sync symbol stores nothing
   pass_backpressure   Egress held for 20,000 cycles while a pass runs, the pass completes once
   b2b_pass_host       Source always valid, a pass and host reads and writes still complete
   sync_overrun        Sync periods under 16 refused, back-to-back sync symbols overrun
   tone_raise          Tone count raised with lines in service, added tones zeroed
   mask_converged      A converged line masked for 32 sync symbols, row and column unchanged, residual
                       back at -45 dB after unmasking
   track_perturbed     Tracking from a perturbed start within 1 dB of the double-precision run
   reset_mid_pass      Reset while a pass runs, no coefficient write after it, transfers in the first
                       cycle after it
   robust              Impulses 20 dB above the error floor on 10 % of sync symbols, a line that
                       leaves in disorder is masked within 2 symbols and the other lines keep their
                       residual
   pass_length         Pass length at full load (limit 8 symbols), lane busy while a pass runs
   ==================  ================================================================================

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

The coverage target (``make coverage``) builds the top-level testbench in
Verilator with line coverage, which counts blocks and branches, and with the
cover points. It builds each of the four configurations and runs every
Verilator row of the test list in the build of its row. The test summary then
decides which runs count. A run that passes, or fails only as the known-issues
list says, is merged. A run that fails otherwise is left out and reported, and
a run that ends without a verdict or a coverage file fails the target.

Only the design's own sources, ``rtl/*.sv``, are measured. Checkers,
testbench and formal harness are left out of the figures. A point in a module
that is instantiated several times, or built in several configurations, is hit
when any instance hit it. Verilator counts a statement block as one line
point, so the line figures count blocks, not source lines.

The target fails when the lines or the branches are under 90 % in total, when
a cover point is never hit, when an exclusion has no reason, or when an
excluded line no longer holds the text its exclusion names. It leaves the
merged database, annotated sources, the missed points and the cover point
counts in its own build folder. With the four builds made in parallel it
took 9 minutes on 8 cores.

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

The figures below were measured by ``make coverage`` on the tree as it stood
when this section was written.

The last measurement merged 58 of the 60 Verilator runs. The two runs of
reg_access (default and l2t4 builds) failed outside the known-issues list,
because the tree was then taking in the joining estimator, and were left
out. The figures per file are shown in the table below. Lines and branches
are 97.5 % and 97.3 % of rtl/ against the limit of 90 %, and 59 of the 86
cover points were hit, so the target failed on its cover points.

.. table:: Line and branch coverage of rtl/ (make coverage)

   ==============================  =========  ======  =========  ======
   File                            Lines      %       Branches   %
   ==============================  =========  ======  =========  ======
   cwk_cmul.sv                     2/2        100.0   2/2        100.0
   cwk_fifo_sync.sv                8/8        100.0   12/12      100.0
   cwk_ram_1r1w.sv                 4/4        100.0   8/8        100.0
   cwk_reset_sync.sv               1/1        100.0   2/2        100.0
   cwk_round_sat.sv                4/4        100.0   0/0        100.0
   cwk_vce_canc_lane.sv            7/7        100.0   22/22      100.0
   cwk_vce_canc_out.sv             15/15      100.0   28/28      100.0
   cwk_vce_canc_seq.sv             26/26      100.0   48/48      100.0
   cwk_vce_canceller.sv            1/1        100.0   2/2        100.0
   cwk_vce_coef_store.sv           9/9        100.0   46/46      100.0
   cwk_vce_ef_pilot.sv             2/2        100.0   4/4        100.0
   cwk_vce_egress.sv               9/9        100.0   16/16      100.0
   cwk_vce_error_former.sv         19/20      95.0    45/46      97.8
   cwk_vce_feq.sv                  5/5        100.0   12/12      100.0
   cwk_vce_ingress.sv              25/25      100.0   58/58      100.0
   cwk_vce_line_ctrl.sv            25/29      86.2    33/34      97.1
   cwk_vce_mon_collapse.sv         14/14      100.0   20/20      100.0
   cwk_vce_mon_gate.sv             16/16      100.0   32/34      94.1
   cwk_vce_monitor.sv              18/18      100.0   35/36      97.2
   cwk_vce_regs.sv                 26/29      89.7    22/22      100.0
   cwk_vce_regs_cfg.sv             30/30      100.0   17/24      70.8
   cwk_vce_regs_counters.sv        4/4        100.0   8/8        100.0
   cwk_vce_regs_host.sv            11/11      100.0   14/14      100.0
   cwk_vce_store_flight.sv         15/15      100.0   14/14      100.0
   cwk_vce_store_host.sv           25/25      100.0   42/42      100.0
   cwk_vce_upd_commit.sv           16/16      100.0   12/12      100.0
   cwk_vce_upd_feq.sv              31/31      100.0   36/36      100.0
   cwk_vce_upd_join.sv             10/12      83.3    10/12      83.3
   cwk_vce_upd_lms.sv              21/22      95.5    38/42      90.5
   cwk_vce_upd_seq.sv              6/6        100.0   12/12      100.0
   cwk_vce_upd_step.sv             16/16      100.0   30/30      100.0
   cwk_vce_updater.sv              14/14      100.0   13/14      92.9
   Total                           435/446    97.5    693/712    97.3
   ==============================  =========  ======  =========  ======

The cover points never hit in that measurement are listed with the gaps in
Section 8. With the two reg_access runs merged as well, 70 of the 86 points
are hit, so 11 of the misses depend on that test alone.

6 Formal Proofs
===============

SymbiYosys proves the block at 2 lines and 4 tones (``make formal``). Every
multiplier output, the rounded canceller outputs and the error energy sums
are cut to free values, and each task also cuts the unit outputs its
properties do not read, which only widens the behaviour covered. The epoch
and progress tasks take the monitor's verdict as a free input, constrained to
a tone count from 1 to 4. Strengthening invariants tie the tracking counters
to the ingress, FEQ, canceller, egress, flight table and commit state, and are
asserted themselves. Each property is also written as concurrent SVA and bound
into every top-level test. The results below were measured by ``make formal``.

.. table:: Formal tasks

   ==============  ============  ==========  ==================================================
   Task            Engine        Depth       Properties
   ==============  ============  ==========  ==================================================
   flight_prove    k-induction   unbounded   In-flight set and commit lock
   epoch_prove     k-induction   unbounded   Epoch ordering: every tone reads one epoch
   epoch_bmc       BMC           50          Epoch ordering from reset, first commit at cycle 25
   stream_prove    k-induction   unbounded   Nothing lost or duplicated, order kept
   stream_bmc      BMC           32          Nothing lost or duplicated, from reset
   progress_prove  k-induction   unbounded   A pending commit is granted within 16 cycles
   progress_bmc    BMC           80          Commit within 16 cycles, host access within 64
   ==============  ============  ==========  ==================================================

The host-access bound is proved to depth 80 only. The progress tasks allow a
verdict only 256 cycles after a pass ends, which stands for a source whose
symbol index steps by one and is not checked. The coefficient store also has
a proof of its own at 2 lines and 4 tones, with prove, cover and BMC tasks. A
task that fails, errors or ends undecided fails the formal target.

7 Mutants
=========

The mutant table (``dv/mutants/mutants.tsv``) holds 30 one-line faults, drawn
with ``shuf`` across the units, half in control logic, each with its old text,
new text and unit. These are deliberate test faults and never enter the
product. ``make mutants`` applies each to a copy of the tree and runs its
unit's test, or the test named for the row where the unit test cannot see it
(``dv/mutants/row_tests.tsv``). Rows 25 and 26 left the table when the line
controller was rewritten and their lines were gone, and rows 31 and 32 were
drawn in their place. In the last run of ``make mutants`` 26 rows were killed
by their tests and four survived. The four (rows 4, 22, 23 and 30) are proved
equivalent to the design by SymbiYosys miters listed in
``dv/mutants/equivalent.tsv``, which ``make mutants`` proves again before it
runs the rows. No row is waived.

8 Not Yet Covered
=================

The gaps below were found by the coverage measurement of Section 5.3 or by
reading the tests. Each needs the test named with it.

The cover points below were never hit. Each line names the test that would
reach it.

- c_refuse_tone_count, c_refuse_pilot_shift, c_refuse_pilot_seed,
  c_refuse_gate, c_refuse_read_only, c_refuse_unmapped,
  c_cmd_refused_line_cmd_write, c_meet_host_cmd_busy,
  c_meet_tone_count_in_fill, c_meet_two_state_cmds and c_cmd_join_accepted
  are reached by reg_access, which fails at present and is not merged.
- c_refuse_tone_scale_locked: a TONE_SCALE write while a line is ACTIVE. The
  reg_access step that does this is not reached as intended at present.
- c_cmd_unmask_refused: MASK and UNMASK of one line before one boundary.
- c_cmd_refused_batch, c_cmd_refused_clear: JOIN and REJOIN while a join
  batch runs, and for a line in the clear set. They need a joining-estimator
  test.
- c_meet_event_clear: a W1C write of EVENT_STATUS in the cycle its event is
  raised (already in the known-issues list).
- c_meet_counter_clear: COUNTER_CLEAR written while symbols pass.
- c_meet_cmd_at_boundary, c_meet_cmd_before_boundary: LINE_CMD access phases
  placed in the boundary cycle and the cycle before it, by a test that sweeps
  the write across the first beat of a symbol.
- c_meet_mask_and_state_cmd: MASK and LEAVE of one line within one symbol.
- c_meet_collapse_after_cmd: a command for a line whose collapse is found in
  the cycle after the command's access phase.
- c_meet_scale_at_activation: a TONE_SCALE write in the boundary at which a
  REJOIN makes a line ACTIVE.
- c_meet_host_write_in_flight, c_meet_host_write_uncommitted: a host
  coefficient write to a tone inside the tone count while traffic and a pass
  run. b2b_pass_host writes to a spare tone outside the count.
- c_meet_commit_race_first_beat: a first beat admitted in the cycle its
  tone's commit becomes ready, for example b2b_pass_host on l2t4 over several
  seeds. The coefficient store unit test and its proof cover the case at unit
  level.
- c_meet_error_write_host_tap: a host tap write while a sync symbol's errors
  are written.
- c_meet_host_cmd_at_done: HOST_CMD written in the cycle the previous access
  completes.

The line and branch points below were never hit.

- cwk_vce_error_former.sv, error clip: an error below the negative clip
  level. A sync symbol with a large negative error would reach it.
- cwk_vce_line_ctrl.sv, JOIN accepted and LEAVE of a JOINING line:
  joining-estimator tests.
- cwk_vce_line_ctrl.sv, items of the command check function: they read 0
  although commands are checked in every test. Verilator counts the
  combinational block that calls the function once a run, so its items are
  not counted. The command checks are shown by the c_cmd points instead. They
  are not excluded.
- cwk_vce_mon_gate.sv, persistence: a gated row that reaches PERSIST, which
  needs a lasting rise of the error floor over four sync symbols.
- cwk_vce_monitor.sv: the verdict of a malformed sync symbol sent only to
  clear rows, which needs a join row clear.
- cwk_vce_regs.sv, function merge: it is never called, because the register
  storage uses its own copy in cwk_vce_regs_cfg.sv. It should be removed from
  the design.
- cwk_vce_regs.sv and cwk_vce_regs_cfg.sv, refused writes: reached by
  reg_access, not merged.
- cwk_vce_upd_join.sv, cwk_vce_upd_lms.sv and cwk_vce_updater.sv: joining
  entries, completed records, zeroed partial sums and the batch step shift,
  which need a joining-estimator test at the top level.

The unit testbenches are not yet built with coverage, so their runs add
nothing to the figures. The coefficient store's own cover points
(c_commit_race, c_commit_waits, c_flight_full and c_host_write_waits) were
not hit at the top level either.
