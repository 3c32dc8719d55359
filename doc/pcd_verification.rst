..
   ============================================================================
   pcd_verification.rst : precoder test plan and results
   ============================================================================

###########################################
candlewick-PCD Verification Plan
###########################################

1 Design
========

The precoder is verified at its top level against a C reference model, by a
unit testbench of the feedback unit, and by assertion checkers bound into
every unit and into the top level. The reference model and the top-level tests
are written from the interface specification alone, by verifiers who do not
read the RTL bodies, and every expected value comes from the model. Where the
design and the specification disagree, the specification decides.

Every simulation runs with assertions on and from a random initial state
(``+verilator+rand+reset+2``), and every run ends at a cycle limit with a
failure if it hangs. The commands that run each step are in
``dv/pcd/pcd.mk``, and tools/ names the tools behind them.

2 Testbench
===========

2.1 Parts
---------

The top-level testbench (``dv/pcd/tb``) drives the block through its ports
only. Its parts are listed below.

.. table:: Top-level testbench parts

   ==================  =================================================================
   Part                Function
   ==================  =================================================================
   Data source         AXI4-Stream master: back to back, full-load pacing of 17.5
                       cycles a beat, random gaps, and beats 1 to 3 of each tone
                       accepted 17, 35 and 52 cycles after beat 0. An optional symbol
                       period (143,750 cycles) holds each symbol's first beat. Inserts
                       each framing error kind at a chosen beat
   Coefficient source  Packets of random sets, random orders and scales, and packets
                       cut short, without TLAST, with a tone beyond MAX_TONES or an
                       order that is no permutation; optional random gaps
   Output sink         Ready always, random with a set percentage, or long stalls
   APB master          Register accesses, an access started in the first cycle after
                       reset, wait states counted
   RAM models          Both SRAMs, read data two cycles after the address, old data on a
                       read of a word written in the same cycle, random contents before
                       the first fill, backdoor peek
   Scoreboard          Every output beat bit-exactly against the model (data, sideband,
                       bypass flag, tag, TLAST), the set of every tone against the RAMs
                       at its header read, RAM writes to a tone in flight, register write
                       responses, latency per tone, output watchdog
   Invariant checker   Concurrent assertions bound into ``cwk_pcd`` (Section 2.3)
   Model over DPI-C    Expected outputs, register values, RAM images, and the
                       channel library for the accuracy run
   Cycle watchdog      Ends a test at its cycle limit (2,000,000 unless the test list
                       sets MAX_CYCLES) with a failure
   ==================  =================================================================

The data source, the output sink, the APB master, the RAM models and the
seeded random generator are shared with the canceller's testbench and kept
once in ``dv/common``. The precoder's testbench sets their beat and sideband
types, beat limits and the settling time of the APB check by parameter. The
symbol period of the source and the wait-state count of the APB master are
options that the canceller leaves unused.

2.2 Reference Model
-------------------

The model (``dv/pcd/model``) is transaction level and bit-accurate. The
scoreboard hands it every accepted data beat, packet beat and register write
in the order the block sees them within a cycle: data beat first, then packet
beat, then the register write, so that a write in the cycle of a symbol's
first beat acts from the next symbol and a packet whose last beat meets the
first beat of its tone commits after that tone.

For each data beat the model applies the framing checks and the bypass of
Section 7 of the specification, fixes the effective set and the linear flag at
the symbol's first beat, and takes the tone's set from its image of the RAMs
at the tone's first beat. A first beat of tone 0 that closes a symbol while a
tone is open waits in the ingress's holding entry, and a packet for tone 0 that
ends in the meantime commits before the tone is admitted. The model therefore
takes that tone's set only when the scoreboard reports the tone's header read
at the feedback RAM port (``pcd_model_header_read``), or at the next accepted
data beat, whichever comes first. When the last beat of a tone arrives it runs
the feedback and feedforward arithmetic of Sections 4.4 and 4.5 in 64-bit integers
with exact sums, and forms the output beats with their tag. For each packet it
applies the checks of Section 5.3 and, for a packet that passes, writes its
words into the image at once, because a first beat of its tone accepted later
waits for the commit. It keeps the registers, counters and events of Section
10. Values that depend on timing the specification leaves open (busy and cycle
counters, COMMIT_COUNT and STATUS while commits are pending, host status while
a read is busy) come back with a zero mask and are not checked.

The model's self-test (``make -f dv/pcd/pcd.mk pcd-model-test``) checks the
rounding, saturation and wrap, the identity sets at 16, 8 and 2 lines, a
two-line case computed by hand, the RAM layouts against the word 0 example of
Section 5.2, the framing error at every beat position of a tone, the restart
of a symbol by a new index, packet drops and the register refusals.

2.3 Invariants
--------------

The checker ``cwk_pcd_tb_chk`` is bound into the top level in every test and
watches only its ports. Its assertions are listed below. The scoreboard adds
its own set and flight checks, and the feedback unit's bound checker the lane
check of lines outside the effective set, also listed.

The scoreboard takes a tone's set at its header read, the first read of the
tone's words at the feedback RAM port, as the specification does. It then
compares every word of the set in both RAMs with the model's set of the tone.
A tone is in flight from its first beat, or for a held first beat from the
moment it leaves the holding entry, until its last feedforward read. Host RAM
reads are told apart from the datapath's: the scoreboard follows HOST_ADDR and
HOST_CMD, and the one read at the RAM port that matches the posted address is
the host's unless it is the next word of a tone in flight. Host reads
therefore never count towards a tone's flight.

.. table:: Invariants

   =====================  ===================================================================
   Invariant              Check
   =====================  ===================================================================
   No tone lost or        Every output beat carries the sideband and TLAST of the oldest
   duplicated             accepted input beat not yet out (a_egress_owed, a_egress_order)
   Bypass of aborted      A bypassed beat carries its input data unchanged (a_bypass_data).
   tones                  Precoded beats form whole tones, groups 0 to G-1 of one tone with
                          one symbol index, sync flag, mask and tag and no TLAST before
                          group G-1, so a tone cut short by an abort leaves bypassed
                          (a_tone_whole)
   Set atomicity by tag   A precoded beat carries the tag that the tone's header word held
                          in the feedback RAM at the tone's header read, a bypassed beat
                          carries tag 0 (a_set_tag). The scoreboard compares every
                          word of the tone's set in both RAMs with the model's set at the
                          tone's header read, and fails any write to the tone's words from
                          its first beat until its last feedforward read
   Non-effective line     A precoded beat returns the input of every line that is invalid
   neither contributes    in TUSER or whose LINE_ENABLE bit fell before the symbol started,
   nor receives           and zero for lines at or above L (a_ineffective_line). In the
                          feedback, a lane word is enabled only when its own line and the
                          line of its row are both in the tone's effective set
                          (a_lane_effective_source, a_lane_effective_row in
                          ``cwk_pcd_feedback_chk``). That such a line adds nothing to the
                          feedforward sums is checked by the scoreboard, because the model
                          leaves it out of every sum
   No dropped packet      After the fill, every RAM write is a word of the oldest accepted
   moves a coefficient    packet not yet committed on that RAM, at its tone's address, and
                          a packet leaves the list when all its words are written
                          (a_fb_commit, a_ff_commit)
   =====================  ===================================================================

2.4 Builds
----------

The test list (``dv/pcd/tests/tests.txt``) names each run by test, build,
simulator and seed. The builds are listed below. The identity fill takes
MAX_TONES x max(WB, WP) cycles (122,880 at full size), so most tests run at 64
tones, and the targets at full size.

.. table:: Test builds

   =========  =======  =========  =============================================
   Build      Lines    Tones      Defines
   =========  =======  =========  =============================================
   default    16       2,048      none
   t64        16       64         CWK_PCD_MAX_TONES=64
   l8         8        2,048      CWK_PCD_NUM_LINES=8
   l2t4       2        4          CWK_PCD_NUM_LINES=2, CWK_PCD_MAX_TONES=4
   =========  =======  =========  =============================================

3 Tests
=======

The tests are listed below with what each checks beyond the scoreboard and the
invariant checker, which check every beat and every RAM write in every test.

.. table:: Top-level tests

   ==================  ================================================================================
   Test                Checks
   ==================  ================================================================================
   smoke               Identity sets on a few tones, counters after the symbols
   reg_access          Reset value of every word, PSLVERR on every hole and unaligned address,
                       read-only and write-only registers, strobes, TONE_COUNT refusals, HOST_CMD
                       refused with a strobe low and past either RAM, host reads of the last words,
                       W1C with strobes, the interrupt, COUNTER_CLEAR with its byte off and on
   reg_first_cycle     An APB access in the first cycle after reset, a data beat and a packet beat
                       offered all through the fill and never withdrawn, both slaves not ready
                       before MAX_TONES x max(WB, WP) cycles, FILL_DONE, then both beats taken
   identity            Identity sets with random and linear codes, random inputs, a sync symbol,
                       the RAM images after the fill
   random_coef         Random sets at scales 0 to 3, random TUSER masks and LINE_ENABLE
   modulo_codes        Every code 0 to 15 on every line, random and grid inputs
   sync_linear         Sync symbols precoded linearly whatever the codes
   ctrl_linear         CTRL.LINEAR set for two symbols, then cleared
   line_boundary       A line enabled and another disabled at each of nine symbol boundaries, source
                       back to back, the write landing from eight beats before to just after the
                       boundary, and a sync symbol among them
   line_full_load      The same at full load: 2,048 tones with random sets at 17.5 cycles a beat and
                       143,750 cycles a symbol, the write landing two beats before each of three
                       boundaries, a sync symbol among them
   config_race         LINE_ENABLE, CTRL.LINEAR and TONE_COUNT written while a symbol's first beat is
                       offered from zero to six cycles later, so that the write's access phase ends in
                       the cycle the beat is accepted in some trials, counted and required
   sync_after_data     Sync symbols right after data symbols, back to back, bit-exact
   malformed           Every framing error kind at the first beat, the last beat and a random one,
                       each followed by a clean symbol, a symbol starting at tone 1, random errors
                       under random egress backpressure
   frame_in_flight     A framing error (wrong group, early TLAST, restart with a new index, wrong
                       tone, mask change) at every beat position of a tone in flight while a packet
                       for that tone waits for its commit, and the next symbol using the new set
   packet_flight       A packet for a tone in flight commits after the tone
   packet_b2b          Two packets for one tone back to back, the later stays
   packet_faults       Packets cut short, without TLAST, with a bad tone and with a bad order,
                       between good ones, DROP_COUNT, PACKET_DROP and the interrupt
   packet_traffic      Packets streaming during traffic, some faulty, random gaps and backpressure
   commit_hold         Commit length on the RAM ports and the hold of the tone's first beat
                       offered in the cycle after the packet's last beat
   commit_race         The tone's first beat offered from four packet beats before the packet's
                       last beat to two cycles after it, so that the two meet in one cycle
   tone_count          TONE_COUNT changed between symbols and while a symbol streams
   backpressure        Long egress stalls while sets commit
   reset_traffic       Reset in mid-symbol and mid-packet, an access in the first cycle after it, the
                       fill rewriting every used word, traffic after it
   full_scale          Full-scale inputs, linear and modulo, SAT_COUNT and OUTPUT_SAT, all-zero inputs
   host_read           Host reads of both RAMs idle and under traffic, HOST_DONE, a second command
                       while one is busy
   latency             Latency back to back, at full-load pacing and at the beat limits (limit 320)
   full_load           2,048 tones at 143,750 cycles a symbol with a full refresh of 2,048 sets
                       streaming in: lane busy of both groups, refresh length, symbol period
   accuracy            Sets and points from the channel library, every output to its receivers
   meet_event_clear    A write of 1 to PACKET_DROP's status bit swept across the edge at which a
                       dropped packet raises it: the bit stays set when the raise comes in the
                       cycle of the clear or later, and is cleared otherwise
   meet_counter_clear  COUNTER_CLEAR swept across the edge at which a dropped packet counts in
                       DROP_COUNT: 0 after a clear at that edge or later, 1 after a clear two or
                       more cycles earlier
   meet_host_commit    Host reads of a feedback and a feedforward word of a tone whose packet
                       commits, started at delays that sweep across the commit's write of that
                       word: every read returns the old or the new word
   held_restart        Tone 0 of a new symbol held in the ingress's holding entry while the last
                       beat of a packet for tone 0 arrives, at every beat position of the open
                       tone: the tone waits for the commit, its set at the header read is the
                       new one and it leaves with the new tag
   ==================  ================================================================================

The sweeps of meet_event_clear and meet_counter_clear first measure, with
reads whose setup phase crosses it, the edge at which a dropped packet shows
in the register, and fail when no single such edge exists. A read returns the
value held in its setup phase, and a write acts at the end of its access
phase, so both are placed to the cycle from the port. The specification does
not say in which cycle a counter's increment falls, so a COUNTER_CLEAR one
cycle before the counter shows the increment may read 0 or 1 and is reported
only.

The test target counts a run as passed when it prints its pass line and no
error. A failing run listed in the project's known-issues list is counted as
failed and reported, but does not fail the target.

4 Coverage
==========

4.1 Cover Points
----------------

The cover points of the test plan are cover properties of the module
``cwk_pcd_cover`` (``dv/coverage``), which the precoder's coverage builds bind
into ``cwk_pcd``. They watch the ports, the records between the units, and a
few named flops inside the units where no port shows the case: the ingress's
holding entry, the feedback's lane choice and prefetch levels, and the
register unit's event raise. The modulo and saturation points are cover
properties of ``cwk_pcd_fb_cover``, which the feedback unit's testbench
instantiates. Its testbench sets a code's bit when a row of that code wrapped
in that direction, or a linear row saturated, and the unit's v matched the
reference. The points are listed below.

.. table:: Cover points

   ===================================  ===================================================================
   Point                                Hit when
   ===================================  ===================================================================
   c_abort_beat1 to c_abort_beat3       A tone is aborted after 1, 2 or 3 beats, that is by a framing
                                        error at that beat position of a tone in flight
   c_abort_beat1_pending to             The same while a packet for the aborted tone is pending
   c_abort_beat3_pending
   c_restart_held                       A new symbol's first beat waits in the ingress's holding entry
   c_restart_held_tone0_pending         The same while a packet for tone 0 is pending
   c_fb_contexts_full                   All three feedback contexts are taken
   c_fb_lanes_contended                 The lanes take a word of one context while another context holds
                                        a prefetched word
   c_fb_lanes_younger                   The lanes take a word of a younger context while the oldest holds
                                        one
   c_fb_wrap_re_up, c_fb_wrap_re_down,  Every code 2 to 15 has wrapped up and down, in the real and in the
   c_fb_wrap_im_up, c_fb_wrap_im_down   imaginary part (feedback unit)
   c_fb_linear_row_sat                  A linear row saturated (feedback unit)
   c_drop_early_last,                   A packet is dropped for early TLAST, missing TLAST, a tone of
   c_drop_missing_last, c_drop_tone,    MAX_TONES or more, or an order that is no permutation
   c_drop_order
   c_packet_ok                          A packet is accepted
   c_packet_both_buffers_full           A packet beat is offered while both staging buffers hold one
   c_commit_meets_tone_start            A packet's pending flag rises in the cycle its tone's start is
                                        recorded, so the commit is ready in the cycle the tone's first
                                        beat passes its checks
   c_egress_stall_commit                The egress is held by backpressure while a commit writes
   c_host_read_meets_commit             A host read and a commit's write of the same word come within
                                        four cycles
   c_ff_sat, c_ff_sat_beat              A feedforward output saturates, and four or more in one cycle
   c_event_meets_clear                  An event is raised in the cycle a write clears its status bit
   c_clear_meets_increment              COUNTER_CLEAR in the cycle a unit pulses a counter's increment
   ===================================  ===================================================================

4.2 Measure
-----------

Each top-level build of the test list and each build of the feedback unit's
testbench is compiled once with Verilator's line and branch coverage and the
cover points, and the same build runs the tests. Every Verilator run of the
list writes its own coverage file, and the feedback unit's runs are merged
into one file. The precoder joins ``make coverage`` with these runs, and
``make -f dv/pcd/pcd.mk pcd-coverage`` reports the precoder alone. The report
counts the lines and branches of the precoder's own sources, ``rtl/cwk_pcd*``,
apart from the shared primitives, and fails under 90 % of either, on a cover
point never hit and not named in the known-issues list, and on an exclusion
without its reason.

4.3 Exclusions
--------------

Exclusions are Verilator configuration commands in
``dv/coverage/cwk_pcd_exclusions.vlt``, each with its reason and the start of
the first excluded line, which the report checks. The file holds none, because
the figures meet the limit without them.

4.4 Results
-----------

The figures below come from ``make coverage`` in the whole per-landing run
of the final design on 8 cores (verification plan of the canceller, Section
9.3), which merged the Verilator runs of both blocks' test lists and the
feedback unit's runs of its three builds and reported the precoder's sources
apart. The precoder's exclusion file is empty.

.. table:: Coverage of the precoder

   =========================  ===================  =====
   Figure                     Measured             Limit
   =========================  ===================  =====
   Lines of rtl/cwk_pcd*      94.8 % (452 of 477)  90 %
   Branches of rtl/cwk_pcd*   99.7 % (591 of 593)  90 %
   Cover points hit           29 of 29             all
   =========================  ===================  =====

The lines not hit in the earlier run of ``make -f dv/pcd/pcd.mk pcd-coverage``
(94.6 % of 461 lines, before the pipelining changes) lay in the register unit (14), the
feedback row stage (6) and the ingress (5), and the branches not hit in the
register unit and the feedforward lane. They were not examined, because the verifiers do not read
the RTL bodies. The rarest points were c_commit_meets_tone_start,
c_event_meets_clear and c_clear_meets_increment, hit once each, by
commit_race, meet_event_clear and meet_counter_clear.

5 Targets
=========

The targets of the specification are measured by the tests below. The test
target writes every figure to ``build/pcd/results.txt`` as a line with the
test's id, the figure's name and its value.

.. table:: Targets and the runs that measure them

   ===============================  ===================================  ============================
   Target                           Limit                                Run
   ===============================  ===================================  ============================
   Feedforward lane busy            at most 90 % at full load            full_load, default build
   Feedback lane busy               at most 90 % at full load            full_load, default build
   Full refresh of 2,048 sets       within 4 symbols at full load        full_load, default build
   Full load sustained              every symbol enters in 143,750       full_load, default build
                                    cycles
   Latency, first beat in to last   at most 320 cycles back to back, at  latency, every build
   beat out                         17.5 cycles a beat, and with beats
                                    at 17, 35 and 52 cycles
   Accuracy                         45 dB on 95 % of (line, tone)        accuracy, t64 build
                                    pairs, within 1 dB of the
                                    double-precision precoder
   ===============================  ===================================  ============================

The full-load run offers one beat every 17.5 cycles and holds each symbol's
first beat until 143,750 cycles after the previous one. The refresh of 2,048
packets starts at the first beat of the second symbol. FF_BUSY_COUNT,
FB_BUSY_COUNT and CYCLE_COUNT are cleared there and read at the first beat of
the fifth symbol, so the busy figures cover three symbols in which the refresh
streams. The refresh ends when COMMIT_COUNT reaches 2,048, polled every 256
cycles, so its length is rounded up by at most 256 cycles.

The latency run sends three symbols of 64 tones with random sets in each source
mode, with the sink always ready. A tone's latency is counted from the cycle
its first beat is accepted to the cycle its last output beat is accepted. The
run also reports the cycles per accepted input beat and, with beats at the
limits, the latest acceptance of beats 1 to 3 after beat 0.

The channel library models a band of 2,048 tones, over which the direct
gains fall by up to 30 %, the couplings ripple by up to 3 dB around their
drawn level and every path turns by 1 to 12 cycles of phase. A channel of N
tones takes every (2,048 / N)th tone of that band, so it spans the whole band
whatever N is. For each tone the library orders the lines at random, computes
B and P in double precision, quantizes them with the finest scales that hold
them and draws a bit loading of 2 to 15 for each line.

The accuracy run takes a 16-line channel of 64 tones, every 32nd tone of the
band, with couplings from -25 to -45 dB, loads their sets as packets, sends
eight symbols of the library's points one symbol at a time, and hands every
output to the library, which passes it through the channel and each
receiver's FEQ and modulo. Every output is also checked bit-exactly against
the model. The library precodes the same points in double precision with the
same quantized coefficients, rounding only the output to 16 bits, and
compares the residual of each (line, tone) pair, summed over the symbols,
with the block's. The share of pairs at 45 dB is reported, and the excess
over the double-precision precoder as its mean and its 95th percentile over
pairs (the nearest-rank value). The limit of 1 dB is applied to both.

The model's own accuracy run (``make -f dv/pcd/pcd.mk pcd-model-accuracy``,
part of the test target as unit.pcd_model_accuracy) does the same on all
2,048 tones of a 16-line channel without the simulator. It feeds the
library's packets and points through the model's streams, as the scoreboard
does, and hands the model's outputs to the library. Its figures are those of
the bit-accurate model, which every simulated output matches, and not of a
simulation of the block.

6 Deliberate Test Bugs
======================

To show that the checks can fail, the faults below were applied once, by hand,
to a copy of the testbench outside the repository, between the block's ports
and the testbench, and run in the simulator at 16 lines and 64 tones. They are
deliberate test bugs, not faults of the design, and no switch for them exists
in the testbench. For this run the invariant checker was instantiated on the
faulted signals instead of being bound into the block. Each fault was caught
as listed.

.. table:: Deliberate test bugs

   ===  =======================================  ==============  =============================================
   No.  Fault                                    Test            Caught by
   ===  =======================================  ==============  =============================================
   1    Every RAM write after the fill delayed   packet_traffic  Scoreboard set snapshots (1,355) and output
        by 300 cycles                                            mismatches (64)
   2    Tag bit 0 of precoded output beats       smoke           a_set_tag on every beat, output mismatches
        flipped
   3    One feedforward RAM write of a commit    random_coef     a_ff_commit, set snapshot of the tone, RAM
        dropped                                                  image against the model
   4    Line 1 of a precoded beat changed when   random_coef     a_ineffective_line (160), output mismatches
        the line is invalid in TUSER
   5    TLAST of tone 3, group 1 inverted        smoke           a_egress_order, scoreboard sideband check
   6    Real part of line 0 of precoded beats    smoke           Output mismatches against the model
        off by one LSB
   ===  =======================================  ==============  =============================================

6.1 Mutant Rows
---------------

The precoder's 30 rows of the mutant table (rows 33 to 62) are deliberate
test faults as well, applied by ``make mutants`` to a copy of the tree and
run against the tests named for their unit (``dv/mutants/unit_tests.tsv``).
Rows 48 and 60 survived their tests and are proved equivalent to the design by
SymbiYosys, on a miter that Yosys's own ``miter -equiv`` command builds from
the unit and from a copy with the row applied, in the way the canceller's
Verification Plan describes in Section 7.2 (``dv/mutants/equiv``). Row 53 is
waived with its reason in ``dv/mutants/waivers.tsv``: it writes a staging RAM
word during reset, which by the argument given there a packet overwrites before the buffer can
commit, but the miter requires both copies to write their memories alike.

Row 48 widens the select of a feedforward lane's output beat from more than
one beat to one beat or more. Only the 2-line build has a single beat, so the
row is proved there, once for each of the four lanes, because the lane number
enters the pair that the select shifts. The row changes no register, so every
register is cut and the miter is combinational. Row 60 sets the reset value
of the APB error flag, which is read only while the response is valid, and is
proved in every build of the register unit with the response registers kept
(error, write, host command select and response valid). The same flow finds
the difference of row 58, which its test kills, with those registers kept
(``mutant-equiv-control-58``). Each proof is a make target of its own, fails
unless its task passes, and is listed below with the time that sby reported
in one run of ``make -j2 mutant-equiv`` at a load average near 22 on 8 cores.

.. table:: Equivalence proofs of the precoder's rows

   ===  ===========================  ================  ===================  =========  ====
   Row  Proof (make target)          Tool              Build                Depth      Time
   ===  ===========================  ================  ===================  =========  ====
   48   ``mutant-equiv-48-lane0``    SymbiYosys, PDR   2 lines, lane 0      unbounded  2 s
   48   ``mutant-equiv-48-lane1``    SymbiYosys, PDR   2 lines, lane 1      unbounded  2 s
   48   ``mutant-equiv-48-lane2``    SymbiYosys, PDR   2 lines, lane 2      unbounded  2 s
   48   ``mutant-equiv-48-lane3``    SymbiYosys, PDR   2 lines, lane 3      unbounded  1 s
   60   ``mutant-equiv-60-l2t4``     SymbiYosys, PDR   2 lines, 4 tones     unbounded  11 s
   60   ``mutant-equiv-60-l8``       SymbiYosys, PDR   8 lines              unbounded  13 s
   60   ``mutant-equiv-60-t64``      SymbiYosys, PDR   16 lines, 64 tones   unbounded  14 s
   60   ``mutant-equiv-60-default``  SymbiYosys, PDR   16 lines             unbounded  16 s
   ===  ===========================  ================  ===================  =========  ====

7 Running
=========

The precoder's checks run from the repository root with the commands below.
Test logs, builds and the model library are placed in ``build/pcd``.

.. table:: Commands

   ===================================================================  ======================================
   Command                                                              Runs
   ===================================================================  ======================================
   ``make -f dv/pcd/pcd.mk pcd-lint``                                   Verilator -Wall and slang on the
                                                                        default, l2t4 and l8 builds, and on
                                                                        the testbench in every test build
   ``make -f dv/pcd/pcd.mk pcd-model-test``                             The model's self-test
   ``make -f dv/pcd/pcd.mk pcd-test``                                   Every testbench build once, the model
                                                                        self-test and the test list, the
                                                                        figures to build/pcd/results.txt and a
                                                                        last line with the passed and failed
                                                                        counts
   ``make -f dv/pcd/pcd.mk pcd-test-one TEST=t CFG=b SIM=s SEED=n``     One run of the list
   ``make -f dv/pcd/pcd.mk pcd-model-accuracy``                         The model's accuracy on 2,048 tones,
                                                                        also part of pcd-test
   ``make -f formal/pcd/formal.mk formal-pcd``                          Every formal task, two at a time
   ``make -f formal/pcd/formal.mk formal-pcd-<file>.<task>``            One formal task (Section 9)
   ``make -f dv/pcd/pcd.mk pcd-coverage``                               Every testbench build, the Verilator
                                                                        runs of the list and the feedback
                                                                        unit's tests, then the coverage report
                                                                        of the precoder alone in
                                                                        build/pcd/cov/report
   ===================================================================  ======================================

The Verilator builds compile with two jobs, one build at a time, and the tests
run two at a time. The default build's testbench takes about ten minutes to
compile on a loaded machine, and the whole list about as long again.

``make pnr-pcd`` also runs two tests on the synthesized netlist of the whole
block at 2 lines and 4 tones, in the simulator with the cell models and every
register starting at x. The first is the smoke test of this testbench, with
its scoreboard and port checker. The second, ``syn/pnr/cwk_pcd_reset_tb.sv``,
holds reset for 16 cycles with every data input at x, checks from the third
cycle on that every control output is known and that the outputs of Section 8
of the specification are low, then releases reset and checks the control
outputs for 256 cycles and one register read.

8 Results
=========

The figures below come from one run of ``make -f dv/pcd/pcd.mk pcd-test`` on
a copy of the repository at a single commit, in Verilator unless the table
says otherwise. Each names the test id of the run that measured it.

.. table:: Measured targets

   ====================================  ===========  ==========  ===================================
   Figure                                Measured     Limit       Run
   ====================================  ===========  ==========  ===================================
   Feedforward lanes busy at full load   85.48 %      90 %        full_load.default
   Feedback lanes busy at full load      51.29 %      90 %        full_load.default
   Full refresh of 2,048 sets            1.38 sym.    4 symbols   full_load.default
   Symbol period at full load            143,750      143,750     full_load.default
   Latency, back to back                 289 cycles   320         latency.default (seeds 1 to 3)
   Latency, 17.5 cycles a beat           226 cycles   320         latency.default (seeds 1 to 3)
   Latency, beats at 17, 35 and 52       226 cycles   320         latency.default (seeds 1 to 3)
   Pairs at 45 dB                        100.00 %     95 %        accuracy.t64, seed 1
                                         99.71 %                  accuracy.t64, seed 2
   Excess over double precision, mean    0.229 dB     1 dB        accuracy.t64, seed 1
                                         0.257 dB                 accuracy.t64, seed 2
   Excess over double precision, 95th    0.966 dB     1 dB        accuracy.t64, seed 1
   percentile over pairs                 0.996 dB                 accuracy.t64, seed 2
   ====================================  ===========  ==========  ===================================

The full-load figures cover the three symbols in which the refresh streams,
431,254 cycles. With beats at the limits the latest acceptances of beats 1 to
3 were 17, 35 and 52 cycles after beat 0. Back to back the source was held to
one beat every 15.1 cycles on average by the block's admission.

The accuracy rows were measured after that run, when the channel's tones were
spread over the band, with ``make -f dv/pcd/pcd.mk pcd-test-one
TEST=accuracy CFG=t64 SEED=1`` and ``SEED=2`` in Verilator and with
SIM=simulator at seed 1, which gave the same figures as Verilator. In each
run every one of the 512 tones reached the channel library, and every output
sample matched the bit-accurate model. The worst single (line, tone) pair was
1.76 dB (seed 1) and 2.26 dB (seed 2) above the double-precision precoder
with the same coefficients. The limit of 1 dB is applied to the mean and to
the 95th percentile.

The model's run on the whole band is listed below. It is a run of the
bit-accurate model alone, not a simulation of the block, measured by
``make -f dv/pcd/pcd.mk pcd-model-accuracy`` in 8 seconds.

.. table:: Accuracy of the bit-accurate model, 16 lines, 2,048 tones, 8 symbols, seed 1

   =============================================  ==========  ==========
   Figure                                         Measured    Limit
   =============================================  ==========  ==========
   Pairs at 45 dB                                 99.74 %     95 %
   Excess over double precision, mean             0.227 dB    1 dB
   Excess over double precision, 95th percentile  0.942 dB    1 dB
   Excess over double precision, worst pair       2.568 dB
   =============================================  ==========  ==========

All 72 runs of the test list and the model's self-test passed (73 passed, 0
failed), and ``pcd-lint`` reported no warning. The other figures of the run
are listed below.

.. table:: Other measured figures

   ========================================  ==========================  ==============================
   Figure                                    Measured                    Run
   ========================================  ==========================  ==============================
   Reset release to both slaves ready        122,883 cycles (fill        reg_first_cycle.default
                                             122,880)
   Same, 64 tones and 2 lines with 4 tones   3,843 and 15 cycles         reg_first_cycle.t64, .l2t4
   Wait states of the first access after     1                           reg_first_cycle
   reset
   Commit on the RAM write ports             60 cycles (14 at 8 lines)   commit_hold.t64, .l8
   Hold of a first beat offered right        64 cycles (18 at 8 lines)   commit_hold.t64, .l8
   after its packet's last beat
   First beat and last packet beat met in    1 of 9 offsets              commit_race.t64
   one cycle
   Configuration writes that met a first     3 of 21 trials              config_race.t64
   beat in one cycle
   Second HOST_CMD while a read is busy      refused                     host_read.t64
   Saturated output samples                  474                         full_scale.t64
   Latency at 8 lines, worst of the three    105 cycles                  latency.l8
   source modes
   ========================================  ==========================  ==============================

The full-load run gave the same figures in the simulator, and the accuracy run
in the simulator the same as in Verilator.

The test line_full_load joined the list after that run. It was run alone, at a
later commit, with ``make -f dv/pcd/pcd.mk pcd-test-one TEST=line_full_load
CFG=default`` in Verilator and with SIM=simulator, and passed in both: 32,768
beats of four symbols, every output bit-exact across three boundaries at which
a line was enabled and another disabled.

The tests meet_event_clear, meet_counter_clear, meet_host_commit and
held_restart joined the list after that run. Their Verilator runs ran in the
coverage run of Section 4.4 and passed, meet_host_commit after the fix
described there, and held_restart also passed in the simulator at 64 tones.
Their figures are listed below.

.. table:: Requests that meet

   ========================================  ==========================  ==============================
   Figure                                    Measured                    Run
   ========================================  ==========================  ==============================
   Dropping beat to PACKET_DROP shown        raised 1 cycle after        meet_event_clear.t64
   Clears in the cycle of the raise          1 of 25, bit stayed set     meet_event_clear.t64
   Dropping beat to DROP_COUNT shown         2 cycles after              meet_counter_clear.t64
   Clears in the cycle of the increment      1 of 25, counter read 0     meet_counter_clear.t64
   Clear one cycle before the increment      counter read 0              meet_counter_clear.t64
   Host reads within 4 cycles of the         6 of 48 (old/new 20/28)     meet_host_commit.t64
   commit's write of their word
                                             20 of 48 (old/new 12/36)    meet_host_commit.l2t4
   Held restart beats that waited for the    3 of 3 (every position)     held_restart.t64
   commit and left with the new tag          1 of 1                      held_restart.l8
   ========================================  ==========================  ==============================

9 Formal Proofs
===============

9.1 Block-Level Contract
------------------------

The harness ``cwk_pcd_contract_fv`` drives the whole block through its ports
with free data and coefficient streams, a free APB master that keeps the
protocol and free RAM read data. It keeps the order and tag of each tone's
header word as the RAM writes leave them, because the feedback sequences its
rows by the order, and every other RAM bit is free. Beats are numbered in
acceptance order on both streams, and one beat, chosen freely in reset, is
kept with its sideband, data and tag, so each property on it holds for every
beat. The properties are listed below. Each is also a concurrent assertion
run in every top-level test, by the port checker of Section 2.3 or by the
coefficient store's bound checker.

.. table:: Contract properties

   ====================  ===============================================  ==========================
   Property              Check                                            Simulation
   ====================  ===============================================  ==========================
   No beat lost or       No output beat without an input beat owed.       a_egress_owed,
   duplicated, order     Output beat n carries the sideband and TLAST     a_egress_order
                         of input beat n
   Bypass                A bypassed beat carries its input data and tag   a_bypass_data, a_set_tag
                         0
   Whole tones           Precoded beats form whole tones of one symbol    a_tone_whole
                         and one tag, so an aborted tone's beats leave
                         bypassed
   Set tag               Group 0 of a precoded tone carries the tag its   a_set_tag
                         header held when the tone started
   Tone start            On a free slot, after the fill, never for a      a_start_slot_free,
                         tone whose packet was pending, never with an     a_start_after_fill,
                         abort                                            a_start_not_pending,
                                                                          a_start_abort_apart
   Flight                A flight ends or aborts once, for a slot in      a_end_known,
                         flight                                           a_abort_known,
                                                                          a_end_abort_apart
   Set atomicity         No commit starts and no RAM word is written      a_commit_not_in_flight,
                         for a tone in flight or starting                 a_write_not_in_flight_fb,
                                                                          a_write_not_in_flight_ff
   ====================  ===============================================  ==========================

The proof takes a tone's tag when the ingress starts the tone
(``ing_all_start_valid``). No word of the tone is written from then until its
flight ends, so that is the tag of the tone's header read, which the
specification fixes, also for a first beat held in the replay entry.

The arithmetic is cut out: every multiplier, the feedback's sums and row
values, the feedforward's reads of v and its lane sums are free values. The
end of the identity fill is free too, with the RAM holding identity sets from
before reset, so the first tone can enter a few cycles after reset. Every
trace of the whole fill is among those covered, and each cut only widens the
behaviour covered.

The contract runs at 8 lines and 4 tones, where a tone is two beats and can
be aborted after its first, and at 2 lines and 4 tones. The tasks differ in
the properties they check, because the cost of a bmc step grows at different
rates with them. The properties at the output port make the solver follow
every beat through the ingress, the feedback, the feedforward and the egress
order FIFO, and with them the time of each step about doubles from step to
step, most steeply with order and bypass data. The tone start, flight and
atomicity properties stay cheap.

.. table:: Contract tasks

   ============  =====  ====================================  ===================================
   Task          Lines  Properties                            Streams
   ============  =====  ====================================  ===================================
   l8_order_bmc  8      All of the table                      Packet and APB streams idle
   l8_bmc        8      All but order and bypass data         Free
   l2_bmc        2      Tone start, flight, set atomicity     Free
   ============  =====  ====================================  ===================================

In l8_order_bmc the packet and APB streams are idle. A packet is 25 beats at
8 lines, so none could commit within its depth, and the registers keep their
reset values.

All three are bounded proofs: each checks every trace from reset up to its
depth and nothing beyond. The depths are those that end within a few minutes
on one core (Section 9.3). Property directed reachability was tried on the
2-line block with no loss and the bypass tag added to the properties of
l2_bmc, and stopped undecided at its limit of 10 minutes. No strengthening
invariants were written for k-induction.

The cover tasks show what the bounds reach. At 8 lines an abort inside a tone
is reached in step 7 and a symbol start held in the replay entry in step 7,
counting the reset cycle as step 0. An aborted tone's first beat can reach
the output by step 22 and the beat after it in step 23: a deliberate fault
that lets an aborted tone's beats leave precoded (below) fails l8_bmc at step
23 and passes every step before. So l8_bmc, of depth 24, checks the bypass
of an aborted tone's beats. l8_order_bmc, of depth 15, checks order and
bypass data only on beats that leave before any aborted tone's beats can,
such as those of a symbol malformed from its first beat. No precoded tone
leaves within the 8-line depths. At 2 lines the cover task reaches a commit
waiting for a tone in flight in step 9, a symbol start held in the replay
entry in step 7 and the first precoded tone on the output in step 36, so
l2_bmc checks atomicity against commits that meet tones in flight.

Two deliberate faults were planted, once, in a copy of the egress outside the
repository, to show what the 8-line tasks catch. They are test bugs, not
faults of the design.

.. table:: Deliberate faults in a copy of the egress

   ===  ===================================================  ============================================
   No.  Fault                                                Result
   ===  ===================================================  ============================================
   1    Bypassed beats leave with their group number         Caught by the bypass data property of
        XORed into data bits 1:0                             l8_order_bmc at step 8 (depth 12)
   2    A record of an aborted tone returns its beats        Caught by the whole-tone property of l8_bmc
        precoded                                             at step 23, not by l8_order_bmc at depth 12
   ===  ===================================================  ============================================

Fault 2 was also built into a copy of the whole repository and run with
frame_in_flight at 16 lines and 64 tones in Verilator, where a_tone_whole,
a_set_tag and the scoreboard reported the aborted tones' beats.

9.2 Coefficient Store
---------------------

The harness ``cwk_pcd_coef_store_fv`` drives the coefficient store alone at 2
lines and 4 tones, in an environment that keeps the ingress and feedforward
contracts. Set atomicity and no loss are proved by property directed
reachability, so they hold at every depth. The data of committed words is
checked by the bmc task, on every trace of 32 cycles from reset, which holds
two packets staged in turn and both their commits after the 12-cycle fill.
It follows one bit of one packet beat, both chosen freely in reset, from the
stream to the RAM write port. An unbounded proof needs an invariant that ties
the harness's copy of that bit to the staging RAM word holding it, for either
buffer and at every age of the packet. Property directed reachability did not
find one: it was stopped undecided after 7.5 minutes at frame 20. The
staging RAM's words and buffer order are internal to the store and not named
by the design description, so the invariant was not written by hand.

9.3 Tasks and Times
-------------------

The tasks are listed below. Each ran alone on one core (``taskset -c 0``)
of the 8-core machine, one after the other, through ``make -f
formal/pcd/formal.mk formal-pcd-<file>.<task>``, while other work kept the
load average between 7 and 23. A task that fails, errors or ends undecided
fails its target. The contract tasks have a limit of 1,200 seconds and the
coefficient store's of 900.

.. table:: Formal tasks

   =============================  ===========  =====  ===========  ========  ============
   Task                           Engine       Depth  Holds        Time (s)  Load average
   =============================  ===========  =====  ===========  ========  ============
   contract l8_order_bmc          abc bmc3     15     15 cycles    156       23 to 21
   contract l8_bmc                abc bmc3     24     24 cycles    175       7 to 8
   contract l8_cover              yices        20     20 cycles    22        19 to 17
   contract l2_bmc                abc bmc3     36     36 cycles    152       21 to 23
   contract l2_cover              yices        40     40 cycles    66        17 to 15
   coef_store atomicity_prove     abc pdr      none   every cycle  22        21 to 20
   coef_store no_loss_prove       abc pdr      none   every cycle  7         20
   coef_store bmc                 abc bmc3     32     32 cycles    458       20 to 22
   coef_store cover               yices        32     32 cycles    9         22 to 21
   =============================  ===========  =====  ===========  ========  ============

The nine tasks take 1,067 seconds on one core. The contract tasks ran on the
present design. The coefficient store tasks ran on the design before the
latest pipelining of the lane multipliers and the ingress, which left every
file they read unchanged.

10 Not Run or Not Covered
=========================

The items below were not run, or are covered only in part, at the time of
this document.

- The contract proofs are bounded (Section 9.1). Order and bypass data are
  proved at 8 lines only to depth 15, before any aborted tone's beat leaves,
  and no precoded tone leaves within the 8-line depths, so the set tag of
  precoded beats is checked in simulation only.
  The data of committed words is proved to depth 32 at 2 lines only.
- That a non-effective line adds nothing to the feedforward sums is checked by
  the scoreboard's bit-exact comparison, not by an assertion, because no unit
  port shows the feedforward's pair gating. Its part in the feedback rows is
  checked by the feedback checker's assertions.
- The scoreboard fixes the set of a held first beat at the tone's header read
  or at the next accepted data beat, while the design fixes it at admission.
  A packet for that tone that ends between the two would be expected with its
  new set. held_restart ends the packet while the beat is still held.
- The port checker resolves the tag of every waiting tone of one tone number
  at the first header read of that number. Two such tones take the same tag,
  which is wrong only if a commit of that tone falls between their reads.
- FF_BUSY_COUNT, FB_BUSY_COUNT and CYCLE_COUNT are measured, not predicted by
  the model, because the specification does not fix them cycle by cycle.
- The simulated accuracy run covers 64 tones spread over the band, eight
  symbols and two seeds. The 2,048-tone figure is the model's alone. Each
  pair's residual is summed over eight symbols only, so the per-pair excess
  is noisy, and the 95th percentile of seed 2 lies 0.004 dB under the limit.
  The full-load run uses one seed.
- The deliberate test bugs of Section 6 were run once by hand and are not part
  of the test target.
