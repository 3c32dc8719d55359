..
   ============================================================================
   pcd_design.rst : precoder units and the contracts between them
   ============================================================================

#######################################
candlewick-PCD Design Description
#######################################

1 Units
=======

The precoder is divided into the units below. Module names take the prefix
``cwk_pcd_``, shared primitives take ``cwk_``. Every unit runs on ``clk`` and
the synchronized reset. The package ``cwk_pcd_pkg`` holds the sizes, records
and pipeline constants that the units share, and no precoder file imports the
canceller's package.

.. table:: Units

   ============  ===============================================================
   Unit          Function
   ============  ===============================================================
   ingress       AXI4-Stream slave, framing checks, bypass, admission, slots
   feedback      Tone contexts, order, four MAC lanes, adder tree, rounding, modulo
   feedforward   Four MAC lanes, input-group-major, rounding, saturation
   egress        Order FIFO, AXI4-Stream master, output sideband
   coef_store    RAM ports, packet intake and checks, staging, commits, flight, fill, host
   regs          APB4 registers, counters, events and interrupt
   ============  ===============================================================

The primitives are the 1R1W RAM (``cwk_ram_1r1w``), the synchronous FIFO
(``cwk_fifo_sync``), convergent rounding with saturation (``cwk_round_sat``)
and the reset synchronizer (``cwk_reset_sync``). The lanes use a two-stage
complex multiplier of their own (``cwk_pcd_cmul``) in place of the canceller's
``cwk_cmul``, because a full 16 x 18 product does not fit one stage at the
slow corner. It cuts the 18-bit v into two 9-bit slices, registers the eight
slice products in its first stage and combines them, with an optional
addend, in its second. Its latency is that of ``cwk_cmul``.

2 Tone Flow
===========

A tone is admitted with its first beat. The ingress gives it the next tone
slot in ring order (slot = admitted tones mod 4), and the slot stays the
tone's name in every unit until the feedforward releases it. Every unit
handles tones in admission order, so each interface below carries one record
per tone, in that order, aborted tones included.

.. table:: Tone resources

   ================  ======  ======================================  ===================================
   Resource          Count   Taken                                   Released
   ================  ======  ======================================  ===================================
   Feedback context  3       ``ing_all_start_valid``                 ``fb_ing_ctx_release``
   Tone slot         4       ``ing_all_start_valid``                 ``ff_ing_slot_release``
   Egress credit     EGR     ``ing_egr_push``, one a beat            ``egr_ing_pop``, one a beat
   In-flight entry   4       ``ing_all_start_valid``                 ``ff_store_flight_end`` or abort
   ================  ======  ======================================  ===================================

The ingress admits a first beat only with a context and a slot free, at least
G egress credits, ``ff_ing_waiting`` at most 1, no match in
``store_ing_pending`` and ``store_all_fill_busy`` low. It reserves the G
credits of the tone at its first beat.

3 Unit Contracts
================

3.1 Ingress
-----------

Outputs are registered and follow the admission of their beat by one cycle.
For the first beat of a tone ``ing_all_start_valid`` and ``ing_fb_beat_valid``
pulse together. Every admitted beat pushes one ``egr_entry_t`` with its input
data, TUSER and TLAST, and with ``bypass`` set for a beat that is not precoded.
At the first framing error inside a tone the ingress pulses
``ing_all_abort_valid`` with the slot and the number of beats of the tone
already admitted. ``ing_reg_symbol`` pulses once a symbol at its first beat and
``ing_reg_malformed`` once a malformed symbol.

``s_axis_tready`` is a flop and the slave takes a beat every cycle. Ready is
set ahead for any beat the next cycle may bring, as listed below. The pending
packets and ``ff_ing_waiting`` are compared in the cycle of acceptance, with
the tone that the state names, so no port input reaches ``s_axis_tready``.

.. table:: Ready for the next beat

   ==========================  ===================================================
   State after this cycle      Ready when
   ==========================  ===================================================
   Inside a tone               Always, the beat's order entry is reserved
   Between tones of a symbol   The next tone's context, slot and G credits are free
   Between symbols             Tone 0's context, slot and G credits are free
   After a framing error       One credit is free
   ==========================  ===================================================

A tone reserves the order entries of all its G beats at its first beat. Later
beats of the tone use the reservation, the beat that aborts it included, and
the abort returns the rest. A beat of tone 0 and group 0 with a new index that
arrives while a symbol is open closes that symbol and waits in a one-beat replay
entry. The cycle that takes it aborts the open tone, and the beat is admitted
from the entry as a symbol start in a later cycle, so a start and an abort are
never valid in the same cycle. No port beat is accepted while the entry is
taken.

3.2 Feedback
------------

The feedback holds three contexts and the v buffers of the four slots. It
reads the header word and the B words of a started tone through
``fb_store_rd_en`` and ``fb_store_rd_addr``, and the data arrives with
``store_fb_rd_valid`` exactly ``RAM_RD_LAT`` cycles later. Reads are never
refused. For every tone it pulses ``fb_ff_done_valid`` once, in admission order,
when the tone's 16 v are final or when the tone was aborted, and
``fb_ing_ctx_release`` once when the tone's context is free. The v of a slot
stay readable through ``ff_fb_v_rd_*`` (data one cycle after the request) until
the slot is started again. The v of lines at or above L are undefined. For an
aborted tone only the slot, tone, aborted and beats fields of the done record
are defined. ``fb_reg_busy`` is high in every cycle the lanes take a word.

The feedback is divided into the three modules listed in the table below.

.. table:: Feedback modules

   =======================  ======================================================
   Module                   Function
   =======================  ======================================================
   cwk_pcd_feedback         Contexts, RAM reads, prefetch, lane choice, v buffers
   cwk_pcd_feedback_mac     Operand registers, four MAC lanes, adder tree, sums
   cwk_pcd_feedback_row     Rounding, subtraction from 4u, wrap or saturation
   =======================  ======================================================

Contexts are opened in ring order at a tone start and closed in the same order
when the tone's done record leaves, so the head of the ring is the oldest tone.
A younger tone that finishes first keeps its context until the older ones have
left. The header word is read in the start cycle when no older context takes
the read port that cycle, and otherwise from the context in a later cycle.

The B words of a context are read in row order into a prefetch FIFO of four
words. A context asks for a word only while its FIFO level and its words in
flight stay below four, and the oldest context that asks gets the port. A word
enters the FIFO with its row, the lines of its four lanes, a lane enable and
the number of rows that must be final before it may be taken. A lane is
enabled when its position m is below the row k, its line is effective and the
line of row k is effective, so the row of a line that is not effective sums to
zero and leaves 4u.

In every cycle the lanes take the next word of the oldest context whose needed
rows are final, counting the row in the row stage, and whose row line has
arrived in a beat. Row 0 has no words, so it passes the lanes as a word with
every lane cleared, which is not counted in ``fb_reg_busy``. The v of the row in
the row stage reach the lanes through a bypass in the cycle they are written,
so the last word of row k+1 can be taken 6 cycles after the last word of row k.
The pipeline is shown in the table below.

.. table:: Feedback pipeline, from the cycle a word is taken

   =====  ======================================================================
   Cycle  Stage
   =====  ======================================================================
   0      Word and context chosen, v read from the buffer or the bypass
   1      Slice products of each lane
   2      Complex products, slices combined
   3      Tree sum of the four products, one carry-propagate adder
   4      Row accumulator of the context, u and code of the row looked up
   5      Convergent rounding by 15 + s_B and subtraction from 4u in one adder
   6      Wrap or saturation, v written to the slot buffer and bypassed
   =====  ======================================================================

The done record and ``fb_ing_ctx_release`` leave together from registers, two
cycles after the cycle in which the last v of the tone is written.

An aborted context stops reading and taking the lanes, drops the RAM data that
returns for it and empties its FIFO a word a cycle. It leaves, in its turn,
when none of its reads and lane words is in flight, so nothing of the aborted
tone reaches a context that is opened again.

The v buffers hold 4G v of each slot in registers, written by slot and line in
the row stage. A read returns the four v of one beat. Lines at or above L read
as zero.

3.3 Feedforward
---------------

The feedforward takes the done records in order into a queue of four.
``ff_ing_waiting`` is the number of tones in the queue that have not started in
the lanes, registered. It reads the P words through ``ff_store_rd_en`` and
``ff_store_rd_addr`` with the same latency as the feedback, leaves one free read
cycle after every tone, and pulses ``ff_store_flight_end`` with the slot in the
cycle it issues a tone's last read. It pulses ``ff_ing_slot_release`` once per
tone when it no longer reads the slot's v. An aborted tone issues no read and
no flight end, and passes as a record with ``aborted`` set. Outputs go to the
egress as one ``tone_out_t`` per tone on a valid and ready handshake.
``ff_reg_busy`` is high in every cycle the lanes apply a word, and
``ff_reg_sat_count`` counts the saturated samples of the beat rounded in the
cycle before.

The v beat of the input group is read one cycle before its P word arrives, so
both reach the lanes together. A pair passes the multiplier input register and
the two multiplier stages, and the unit diagonal v_i x 2^(15+s_P) joins the
first pair of output i in its own input group, as the addend of the
multiplier's second stage. The accumulators are 41 bits
wide, one more than the pair sums, because the diagonal term reaches 2^39 at
s_P = 7. Output beat m is rounded in the cycle after the last input group
applies its last pair to it, and the tone's record is written to a two-entry
output queue with the last beat. A tone starts in the lanes only when the
tones in the lanes and in the output queue leave room for its record, so egress
backpressure stalls the lanes at a tone boundary and never inside a tone.

.. table:: Feedforward pipeline, from the read of a P word

   =====  ===========================================================
   Cycle  Stage
   =====  ===========================================================
   0      P word read issued
   2      v beat read issued to the feedback
   3      P word and v beat at the lanes, pair decode and effective gate
   4      Multiplier input register
   5      Slice products
   6      Slice products and diagonal term combined, then accumulated
   7      Output beat rounded and saturated, record written
   8      Saturated samples counted
   =====  ===========================================================

3.4 Egress
----------

The egress holds the order FIFO of EGR_DEPTH entries. A head entry with
``bypass`` leaves at once with its data and tag 0. A head entry without it
waits for the head tone record and leaves with ``x`` of its group and the
record's tag, or, when the record is aborted, with its own data, the bypass
flag and tag 0. The record is consumed after its ``beats`` entries.
``egr_ing_pop`` pulses for every beat that leaves the FIFO for the output
register, which holds one beat and is reloaded in the cycle its beat is
accepted.

3.5 Coefficient Store
---------------------

The store serves the datapath reads in the cycle they are issued, through one
address register, and fills the remaining read cycles with posted host reads.
The read data goes to the datapath straight from the RAM, with
``store_*_rd_valid`` ``RAM_RD_LAT`` cycles after the request. A host read is
captured from the RAM in the same way and returned with ``store_reg_host_done``
one cycle later.

The store is divided into four modules, which are listed in the table below.

.. table:: Coefficient store modules

   ===========================  ====================================================
   Module                       Function
   ===========================  ====================================================
   cwk_pcd_coef_store           Identity fill, host reads, RAM port registers
   cwk_pcd_coef_store_intake    Stream slave, packet checks, staging RAM writes
   cwk_pcd_coef_store_flight    In-flight set by slot
   cwk_pcd_coef_store_commit    Staging RAMs, buffer states, commit lock, commits
   ===========================  ====================================================

The intake counts the beats of a packet and writes each beat, one cycle later,
to the staging RAM of its buffer: the header and B beats to the header RAM of
2 x WB words, the P beats to the P RAM of 2 x WP words. The header is checked
from a register in the cycles after beat 0, so the verdict is ready at the last
beat. A packet is taken or dropped at the beat that ends it, and a beat after
a missing TLAST is taken and discarded without a buffer. ``s_coef_tready`` is
decoded from registers only: it is low during the fill and while the buffer
that would take the next packet still holds one.

The two buffers are filled and committed in turn, so the commit order is the
arrival order. A buffer is held from the cycle after its packet is taken, and
``store_ing_pending`` is the held flag and the tone of each buffer. The in-flight
set keeps a valid flag and a tone per slot, set by ``ing_all_start_valid`` and
cleared by ``ff_store_flight_end`` and by ``ing_all_abort_valid``. The oldest
held packet commits in the first cycle in which its tone is neither in the set
nor named by ``ing_all_start_valid``, and no earlier commit still reads the
staging RAMs. The ingress decided its start one cycle earlier against a
pending set that may not have listed the packet yet, which is why the start
record of the same cycle is compared.

.. table:: Commit decided in cycle s, with C = max(WB, WP)

   ===================  ========================================================
   Cycle                Step
   ===================  ========================================================
   s                    Commit decided, buffer marked committing
   s+1 to s+C           Staging RAMs read in parallel, one word each a cycle
   s+3 to s+C+2         Words at the RAM write ports, header and B words on the
                        feedback RAM, P words on the feedforward RAM
   s+C+2                Last cycle the packet is pending, ``store_reg_commit``
   ===================  ========================================================

A later commit may be decided in cycle s+C, so commits of the two buffers
follow each other without a gap at the write ports. ``store_all_fill_busy`` is
high in reset and from its release until the identity fill ends. The fill
writes tone by tone, in C cycles a tone, and its last words reach the ports one
cycle after ``store_all_fill_busy`` falls, before any tone can be admitted.

3.6 Registers
-------------

The registers drive ``reg_ing_cfg``, which the ingress samples at each
symbol's first beat, and post host reads to the store. Counters and events
take their pulses from the units listed in the top level.

The APB response is decoded from the setup phase and registered, so PREADY is
a flop, held low in reset, and no path runs from the APB inputs to its
outputs. A HOST_CMD refused because a read is busy is decided in the access
phase, because the read may end in between. The counters register their
increments once and a clear drops the increment in that register, so a clear
wins over every increment of its own and the previous cycle. The register
unit is split into ``cwk_pcd_regs`` (decode, configuration, events and
interrupt), ``cwk_pcd_regs_counters`` and ``cwk_pcd_regs_host`` (the host read
window).
