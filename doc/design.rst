..
   ============================================================================
   design.rst : units and the contracts between them
   ============================================================================

#######################################
candlewick-VCE Design Description
#######################################

1 Units
=======

The block is divided into the units below. Module names take the prefix
``cwk_vce_``, shared primitives take ``cwk_``. Every unit runs on ``clk`` and
the synchronized reset. The package ``cwk_vce_pkg`` holds the sizes, records and
pipeline constants that the units share.

.. table:: Units

   ============  ===============================================================
   Unit          Function
   ============  ===============================================================
   ingress       AXI4-Stream slave, framing checks, bypass, admission, tap reads
   feq           Four complex multipliers, convergent rounding, 17-bit output
   canceller     Tone buffer, pair schedule, four MAC lanes, rounding, saturation
   egress        Order FIFO, result FIFO, AXI4-Stream master
   coef_store    RAM arbitration, in-flight set, commit lock, epochs, host, zero fill
   error_former  Pilots, errors, error energy and output power on sync symbols
   monitor       Verdicts, power estimates, statistics, symbol-end release
   updater       Pass sequencer, sign-LMS and fold datapaths, commit buffer
   line_ctrl     Line states, commands, effective and joining sets, fold set
   regs          APB4 registers, counters, events and interrupt
   ============  ===============================================================

The primitives are the 1R1W RAM (``cwk_ram_1r1w``, flops up to 4,096 bits and
a PDK macro above), the synchronous FIFO (``cwk_fifo_sync``), the pipelined
complex multiplier (``cwk_cmul``), convergent rounding with saturation
(``cwk_round_sat``) and the reset synchronizer (``cwk_reset_sync``).

2 Streaming Path
================

2.1 Admission
-------------

A beat is registered at the slave port and admitted in the cycle it passes the
framing checks. In its admission cycle a beat pushes its entry into the egress
order FIFO, and a beat for the lanes issues its tap read. The first beat of a
symbol pulses ``ing_lc_sym_start``. The first beat of a tone for the lanes
pulses ``ing_store_flight_start`` and takes its epoch tag.

A beat is admitted only while the order FIFO has a free entry. The first beat
of a tone for the lanes also needs ``egr_ing_free`` of at least G,
``canc_ing_lanes_free``, and no commit pending for its tone. The first beat of
a symbol also needs ``lc_ing_sym_ready``. Because the order FIFO is the only
credit, egress backpressure stops admission and never stalls the lanes.

The beat that starts a symbol takes the offered tone count as it enters
admission, and again in every cycle in which it waits there, together with its
own last-beat check, so the symbol applies the count offered in the cycle
before its boundary. The later beats are checked against that count, and
``ing_store_sym_tone_count`` carries it to the store from the cycle after the
boundary.

Every beat takes SYNC_LOG2 with it from the port register or the skid entry,
as the register stood in its acceptance cycle. The beat that starts a symbol
classifies itself with its own value, and the later beats of the symbol use
the value the starting beat brought. ``ing_all_sym_sync_log2`` gives that
value from the boundary cycle on and changes only at a boundary, so the line
controller's fold test and the error former's Walsh index use the same
period as the ingress sync check.

The port gate sets the registered ready for the next cycle, so that a first
beat is accepted only when it will not wait in admission for a commit or for
the symbol ready. After a tone's last beat inside a symbol the gate keeps
ready low until the next beat is on the port and then decides from that
beat's TUSER and the framing state. A beat of tone 0, group 0 with a new index
cuts the symbol short. Once every earlier beat has been admitted, the ingress
sends the cut symbol's end marker from the framing state (``frame_closed_q``
marks it sent), and the beat then waits at the port for ``lc_ing_sym_ready``
as a first beat behind TLAST does. Behind TLAST and inside a tone the gate
predicts the opener from the last accepted beat, as tone 0 of a new symbol. A
cut inside a tone is therefore seen only in admission, where it sends the
marker itself and waits.

The gate takes a commit of a tone as pending in the next cycle when the store
shows it pending, or when the updater requests it and none is pending. A first
beat of that tone is then held at the port. A first beat accepted before the
request is covered by ``ing_store_commit_hold``, which is high while a group-0
beat of the requested tone is at the port, in the skid entry or waiting in
admission, and keeps the store from taking the request as pending. At the port
the hold is taken from the handshake itself (``s_axis_tvalid`` and the
registered ready), so a first beat accepted in the cycle of the request holds
it too. The beat is admitted, and the commit then waits for its tone to leave
flight, so a commit can wait for the admission of such a beat as well as for
its flight.
The hold is low while admission waits for anything but the lanes, that is for
egress credit or for ``lc_ing_sym_ready``, whose wait can depend on the
running pass. A first beat then waits for a commit only under egress
backpressure or behind a cut inside a tone.
The commit test in admission also guards the epoch of a tone whose source
changed a stalled beat.

2.2 Slots
---------

The ingress sends one slot a cycle at most to the FEQ, and the FEQ passes it to
the canceller. A slot (``slot_meta_t``) carries a beat for the lanes, an abort
marker, a symbol-end marker, or a beat with a symbol-end marker. A slot issued
in admission cycle a is valid at the canceller input in cycle a + CANC_LEAD.
The ingress presents the slot to the FEQ in the cycle in which the beat's tap
word is on the tap RAM read bus, RAM_RD_LAT cycles after its tap read.

An abort marker closes the tone that is open in the lanes. The ingress sends
one whenever it finds an error while some but not all beats of a tone have been
admitted for the lanes. The symbol-end marker follows the symbol's last slot
and carries the malformed flag.

2.3 Canceller
-------------

For beat b the lanes run 4G - 1 cycles. In cycle c lane k issues no read of
its own; the four lanes share one coefficient read at address
t x S + b x (4G-1) + c, issued RAM_RD_LAT cycles before the lanes need it.
Every tone is followed by one cycle with no coefficient read.

``canc_ing_lanes_free`` is registered. When it is high in cycle a, a first
beat admitted in cycle a finds the lanes and the free cycle done when it
arrives in cycle a + CANC_LEAD. The canceller sees each such admission on
``ing_canc_tone_admit`` (the flight start) and holds the flag low from the
admission until the tone's slot arrives, and it is low while the open tone
still expects a beat. With the lanes idle the flag stays high, so a first beat
on an idle block is admitted in the cycle after its acceptance. The ingress holds a beat that opens a
tone at the port until its own estimate of the lanes' remaining work is at most
five cycles, so a source that never pauses does not queue tones inside the
block.

A beat's first coefficient read is issued in the cycle its slot arrives.
``canc_store_flight_end`` is combinational. It is high with the tone's index in
the cycle the canceller issues the tone's last coefficient read, or in the
cycle an abort marker arrives. After that cycle no read of the tone is issued.

The canceller emits results as ``result_t`` records, one a cycle: the G
result beats of a finished tone on consecutive cycles, one record with
``aborted`` for an abandoned tone, and each symbol-end marker in order after
the results of the tones before it. The ``last`` bit marks group G-1 of a
tone. Abort and symbol-end records copy tone, group, sync and symbol from the
slot that carried the marker. Nothing downstream stalls the results.

2.4 Egress
----------

The egress holds the order FIFO (EGR_DEPTH entries of ``egr_entry_t``) and a
result FIFO of the same depth. For the entry at the head:

- a bypass entry leaves with its own data and the bypass flag;
- an entry with ``abort_before`` first pops the aborted record at the head of
  the result FIFO;
- an entry for the lanes waits for a result. An aborted record makes it leave
  with its own data and the bypass flag, and stays for the tone's other
  entries. A result beat gives the entry its data and is popped.

``egr_ing_free`` is the number of free order entries, registered, and already
counts the pushes and pops of the cycle before.

3 Coefficient Store
===================

3.1 Read Ports
--------------

The store registers both RAMs' address, enable and write buses, so a client's
read request in cycle c returns data on the RAM read bus in cycle
c + RAM_RD_LAT. The canceller's and the ingress's reads always win their port.
The update pass asks with ``*_rd_req`` and is granted in the same cycle
(``*_rd_gnt``). Its data is flagged by ``*_rd_valid`` in the cycle it is on the
bus.

3.2 Flight and Commit
---------------------

The in-flight set holds at most three tones, entered by
``ing_store_flight_start`` and left by ``canc_store_flight_end``. The updater
raises ``upd_store_commit_req`` with the tone and keeps it up until
``store_upd_commit_gnt``. The store registers the request as pending in a
cycle in which ``ing_store_commit_hold`` is low, which holds the tone's first
beat at the port, and grants it in the first cycle in
which the tone is not in flight, counting a flight start in that same cycle.
The updater drives its COEF_WORDS coefficient writes in the cycles after the
grant, one a cycle, and its tap writes (FEQ tracking) in the same window. The
commit is pending until its last write.

The epoch counter counts ``upd_store_pass_done`` pulses. The store presents
the counter, whether a pass runs, and the number of tones already committed to
the ingress, all three from registers updated together.

3.3 Host Access
---------------

A host access is presented by the register unit as a request pulse with its
fields held until ``store_reg_host_done``. A read takes a slot only in a cycle
in which neither the canceller (the ingress on the tap port) reads nor the
updater requests a read on that port. The store gives the updater's read
request the slot in every cycle that the canceller leaves, and the host's read
go sees the request flop, so the read address select keeps its two levels. A
coefficient write waits while its tone is in flight, has a pending commit, or
has been read and not yet committed by the running pass. It also waits while
the updater requests a read of the tone and in the cycle after the request,
because ``upd_store_read_below`` steps only after the grant, and a request
that the canceller's reads delay would otherwise let the write through just
before the pass reads the old word. A tap write waits for the error former's
writes and, with FEQ tracking, for tones from ``upd_store_commit_below`` to
three past ``upd_store_read_below``. The block-level checkers
``a_progress_host`` and ``a_progress_host_latency`` hold every access to these
holds and to its fixed latency, and ``host_bmc`` checks the same at 2 lines
and 4 tones to depth 42.

3.4 Zero Fill
-------------

The ingress gives the store the count in use on ``ing_store_sym_tone_count``,
registered from the boundary cycle. The offered count
``store_ing_tone_count`` is formed combinationally from the requested count,
the count in use and ``offered_q``, which follows the offered count one cycle
late. A request that is not above the count in use is offered in its own
cycle, which is the cycle after the access phase.

A request above the count in use, other than the count already offered, is a
raise. While it is pending the store offers ``offered_q`` or the count in use,
whichever is lower, and raises ``store_reg_fill_busy``. The fill starts once
``offered_q`` is at most the count in use, so a boundary in the start cycle,
which applies the count offered in the cycle before, cannot apply a count
above the fill's first tone. A boundary can also lower the count under a
request that was offered at once: when ``ing_store_sym_start`` marks a
boundary in the cycle that judges the request, and ``offered_q``, the count it
applies, is below the request, the request becomes a raise in that cycle and
the fill starts with it. The strobe arrives late in the cycle, so it only
selects between results formed from registered counts. The first tone is the
count in use after a boundary in the start cycle. The fill writes one zero
word a cycle in the slots that commit bursts leave free, and it waits while
``query_locked`` holds for its tone, which covers flight, a pending commit and
the tones of a running pass not yet committed. At the last word ``offered_q``
takes the requested count, which is then offered from the next cycle, the one
in which the word reaches the RAM. Requests above MAX_TONES are clamped to it,
so a fill always ends.

The checker ``a_fill_tone_unused`` holds every fill write at or above the
count in use and the offered counts of its cycle and the cycle before, and
``a_fill_tone_idle`` keeps it off the tones in flight.

4 Update Path
=============

The error former watches the result stream. On a sync symbol it forms the
errors of every result beat, writes the error word to region 1 of the tap RAM
in the cycle after the beat (the error buffer write always wins its port),
sums error energy and output power per line, and at the symbol-end marker
sends its summary to the monitor four cycles after the symbol-end record. The
summary is valid only in its ``ef_mon_valid`` cycle. The monitor forms the
verdict and power estimate two cycles later and sends the verdict to the
updater, which starts a pass when any row is accepted.

A sync symbol's overrun is decided from the cycle its first beat is accepted
at the port. Every beat takes the store's pass flag and epoch with it through
the skid entry. When a symbol's first beat is admitted, the ingress sets
``ing_ef_pass_seen`` if a pass ran at the port, runs now, or has ended in
between (the epoch moved), and it keeps the flag set while any pass runs until
the next symbol is admitted. The error former takes the overrun at the
symbol's first result from that flag and ``upd_ef_pass_active``. Passes that
start after the port cycle come only from verdicts of earlier symbols, which
arrive before the first result, so nothing is decided later than the port
cycle allows. The store's pass flag falls in the cycle after the last commit
write, so a first beat accepted in the cycle of that write overruns and one a
cycle later does not. No error word is therefore written while a pass runs,
which the block-level assertion ``a_error_store_outside_pass`` checks.

The line controller applies a finished batch, or without the estimator a
cleared line, by the same port cycle. At the done pulse of that pass it notes
the store's epoch, which is the one before the pass ends, and it acts only at
a boundary whose first beat took another epoch at the port
(``ing_lc_sym_epoch``). A first beat accepted by the last commit write and
held at the ingress still carries the old epoch, so its symbol sees the lines
JOINING.

The impulse gate of each line works on the log2 energies of the interface
specification. A row that the gate refuses short of the persistence count adds
the margin (GATE[7:0]) to the average, which is the refused energy clipped to
the threshold and blended in with the usual weight of an eighth. Without it an
energy that alternates with the Walsh index while lines join breaks every run
of refusals and is never taken as the floor.

The updater raises ``upd_all_pass_active`` two cycles after the verdict and
drops it in the cycle of ``upd_store_pass_done``, one cycle after the last
commit write. Per tone it reads the G error words, then with FEQ tracking the G
tap words, at most two tones ahead of the tone's first coefficient read.
``upd_store_read_below`` steps in the cycle after the grant of a tone's first
coefficient read, and ``upd_store_commit_below`` in the cycle after a commit's
last write. The store counts the committed tone itself in that last write
cycle, so a beat let through as the lock drops already takes the new epoch.
A commit's G tap words are written in its first G write cycles.

With the joining estimator built in, ``cwk_vce_upd_join`` holds the row
records and a count of the passes that can update them, which are the passes
of well-formed verdicts with a line in ``batch_lines``. The verdict carries
the lines that were JOINING at the end of the sync symbol in that field, taken
by the monitor at the same instant as the clear set. A pass adds to the
records only when ``batch_lines`` lies inside the symbol's joining set, that
is, when the line-valid mask held every JOINING line. Such an adding pass
takes the records as empty when its tone count differs from that of the
batch's last adding pass, or when ``store_upd_fill_busy`` has been high since
that pass's setup, so the sums of every tone in use cover the same sync
symbols. ``lc_upd_batch_start`` clears the records, the count and the last
adding pass, and takes precedence over a pass setup in the same cycle. The
records and the count are updated in the first cycle of the pass. The batch
completes when every effective or joining row and every row of
``batch_lines`` has a full record after that update, or when the pass is the
48th one counted since the batch start. The count holds at 48, so a later
pass without a batch start completes nothing by this rule. The completion and
the rows to zero are registered two cycles into the pass, before the first
coefficient word returns. A completing pass zeroes every entry whose row has
an incomplete record and whose row or column is in ``batch_lines``, and the
zero takes precedence over the row's own contribution in that pass.
``upd_lc_batch_done`` comes with the done pulse and stays low when a batch
start arrived between the verdict and the end of the pass. The updater checker
keeps its own records from the verdicts with the same rules, asserts that no
batch runs more than 48 counted passes, and asserts that a completing pass
leaves zero in every entry of a short row against a JOINING line.

``mon_lc_counts_final`` is high when the monitor has processed the symbol-end
marker of every symbol that has started. A line's ``mon_lc_collapse`` pulse
comes two cycles after the result record that brings its count to a quarter,
and ``mon_lc_counts_final`` rises three cycles after the symbol-end record, so
it follows the symbol's last collapse pulse by at least one cycle. It is low in
the cycle after ``ing_lc_sym_start``, because a one-beat symbol can be followed
at once by the next symbol's first beat, and ``lc_ing_sym_ready`` follows it
without a register. The line controller's ``lc_ing_sym_ready`` is high when
that holds and no line update is in progress, so the next symbol's effective
set is formed only after the previous symbol has left the lanes.

5 Leave Fold
============

5.1 Line Controller
-------------------

The line controller keeps the fold set (LINE_FOLD) in a register. A line
enters it in the cycle it goes from ACTIVE to FROZEN, by LEAVE at a boundary
or by a collapse, and leaves it only when its fold is taken, a few cycles
after a fold boundary. Reset clears it.

A boundary is a fold boundary when its symbol index modulo 2^SYNC_LOG2 is a
nonzero multiple of 8. The index is taken from the order entry that the
ingress pushes with the boundary beat (``ing_lc_sym_index``), and SYNC_LOG2
is the symbol's own (``ing_lc_sym_sync_log2``). At a fold boundary with a
line in the fold set, after the boundary's own operations, the controller
notes the lowest line L, the set A of the other lines that are ACTIVE or
FROZEN (masked or not) and the tone count, and keeps L in the fold set.

Symbol indices can skip, so a fold boundary can follow a sync symbol at once,
and that symbol's verdict can still be in the error former or the monitor.
The controller therefore decides in the first cycle after the boundary in
which ``mon_lc_verdict_wait`` is low. The monitor holds that signal high for
the six cycles after every symbol-end record, which covers the summary and
the verdict, and a pass that the verdict starts is then already in
``upd_lc_busy``. The boundary comes three or more cycles after the previous
end record, because it waits for ``mon_lc_counts_final``, so the decision
comes at most four cycles after the boundary. The fold is taken when
``upd_lc_busy`` and ``ing_lc_pass_seen`` are both low. The second is the
ingress flag of the boundary symbol that also decides a sync overrun
(Section 4), so a pass that ran when the first beat was accepted, or has run
since, defers the fold to a later fold boundary exactly as it would make a
sync symbol overrun. When the fold is taken, L leaves the fold set, and with
two or more lines in A a fold pass is requested. Otherwise the next line
waits for a later fold boundary. No boundary falls between a noted fold and
its decision, because a symbol takes far longer than four cycles to reach
its end record, and the controller's checker asserts both this and the
four-cycle bound.

JOIN and REJOIN are refused for a line in the fold set and for the line of
the running fold pass. The controller holds that line from the request until
the next ``upd_lc_pass_done``. The command check sees the fold set and this
line as the boundary of its cycle leaves them, but not the end of a pass in
the same cycle.

The start request is registered and goes to the updater in the cycle after
the decision, with the signals in the table below.

.. table:: Fold pass request

   ==========================  =====  ==========================================================
   Signal                      Width  Meaning
   ==========================  =====  ==========================================================
   ``lc_upd_fold_start``       1      One-cycle request, the cycle after the decision
   ``lc_upd_fold_line``        4      L, the lowest line of the fold set
   ``lc_upd_fold_active``      16     A, the other lines ACTIVE or FROZEN after the boundary
   ``lc_upd_fold_tone_count``  12     Tone count applied at the boundary
   ``upd_lc_busy``             1      Pass running, or a verdict pass starting
   ``ing_lc_pass_seen``        1      Pass seen since the boundary beat reached the port
   ``mon_lc_verdict_wait``     1      End record within the last six cycles
   ==========================  =====  ==========================================================

5.2 Updater
-----------

A fold pass uses the pass control, the commit buffer and the commit bursts of
the tracking pass, so its start raises ``upd_all_pass_active`` one cycle after
the request and its end gives the ``upd_store_pass_done`` pulse that steps the
epoch. A flag kept with the pass selects the fold datapath. During a fold pass
the tracking datapath, the joining records and FEQ tracking see no read data
and no commit grant, and ``upd_lc_cleared`` and ``upd_lc_batch_done`` stay
low.

The sequencer issues no tap RAM read and reads every tone's COEF_WORDS words
twice in ascending order. The first sweep captures C_iL and C_Lj of the tone
into one set of registers, and the second computes every word and fills the
commit buffer slot of the tone's parity. Read data returns in issue order, so
the capture of tone t+1 always follows the last use of tone t's registers.
``upd_store_read_below`` steps after the first read of the first sweep, so the
host lock covers the tone from that read until its commit. A tone's reads
still wait for the grant of the commit two tones back.

The fold datapath handles one word of four entries a cycle in the stages
below.

.. table:: Fold datapath stages

   =====  ==================================================================
   Stage  Work
   =====  ==================================================================
   0      Read data registered, word, sweep and tone counters, group scale
   1      Pair of each lane, capture hits and fold flag (i and j in A)
   2      Row and column registers loaded (capture sweep), or C_iL and C_Lj selected
   3      C_Lj negated to 17 bits
   4-6    ``cwk_cmul`` in three stages, C_iL x (-C_Lj) with 34-bit parts
   7      sat(round(-P, 15 + s) + C, 16) in ``cwk_round_sat``, or C written back
   =====  ==================================================================

The negation is taken on C_Lj so that no stage adds a 34-bit negation to the
rounding adder. It is exact because convergent rounding is symmetric about
zero. Slots of lines outside the build are never captured or folded.

A fold pass needs 2 x COEF_WORDS free coefficient read slots a tone. With
every slot free it takes about 122 cycles a tone, and with the unit
testbench's full-load slot pattern 867 cycles a tone, or 12.4 symbols for
2,048 tones (``make -f dv/unit/updater/updater.mk upd-test``, first seed). The
8-symbol bound applies to the pass of a sync symbol only. A sync symbol that
starts while a fold pass runs overruns like any other.

6 Primitives
============

The primitives have the ports below. Datapath registers in them carry no
reset.

.. table:: Primitive interfaces

   ================  ==============================================  ==============================================
   Module            Parameters                                      Ports
   ================  ==============================================  ==============================================
   cwk_reset_sync    none                                            clk, rst_n_in, rst_n_out
   cwk_ram_1r1w      WIDTH, DEPTH                                    clk, rd_en, rd_addr, rd_data, wr_en, wr_addr, wr_data
   cwk_fifo_sync     WIDTH, DEPTH                                    clk, rst_n, push, push_data, pop, pop_data, empty, full, count
   cwk_cmul          A_W, B_W, STAGES                                clk, en, a_re, a_im, b_re, b_im, p_re, p_im
   cwk_round_sat     IN_W, SHIFT_W, ADD_W, OUT_W                     value, shift, addend, result, saturated
   ================  ==============================================  ==============================================

``cwk_ram_1r1w`` returns read data in the cycle after ``rd_en`` and returns the
old data when a word is read and written in one cycle. ``cwk_fifo_sync``
shows its head on ``pop_data`` while it is not empty, and ``count`` is
``$clog2(DEPTH+1)`` bits wide. ``cwk_cmul`` gives p = a x b with
``A_W + B_W + 1``-bit parts, STAGES (2 or 3) cycles after an enabled cycle.
Only the first stage is enabled, and the later stages follow it without an
enable. With two stages the first registers the upper halves of the four
products and the sums of their lower halves with carry, and the second adds
the upper halves and the carry. With three stages the half products of each
product (b cut into its upper and lower half) are registered first. The fold
datapath uses three stages, every other instance two.
``cwk_round_sat`` is combinational and gives
sat(round(value, shift) + addend, OUT_W) with the saturated flag.
