..
   ============================================================================
   interface.rst : ports, formats, memories and registers
   ============================================================================

###########################################
candlewick-VCE Interface Specification
###########################################

1 Design
========

candlewick-VCE cancels upstream far-end crosstalk between up to 16 lines on
up to 2,048 tones and equalizes every line. Samples enter on a 128-bit
AXI4-Stream slave in tone-major order, pass an ingress checker, are equalized
by a one-tap FEQ, are cancelled by four complex MAC lanes and leave on a
128-bit AXI4-Stream master. On sync symbols the block compares every output
with the line's pilot, stores the error, and runs one sign-LMS update pass over
all tones. Coefficients change one whole tone at a time, so every tone of every
symbol is computed with the coefficients of one update epoch, whose tag leaves
with the tone.

The block has one clock, ``clk``, and one asynchronous active-low reset,
``rst_n``. Both SRAMs sit outside the block. Software controls the block
through an APB4 slave and receives one interrupt.

The FEQ is applied before the canceller:

.. code-block:: text

   z_j = F_j x_j                                   FEQ, per line and tone
   y_i = sat16(z_i + round(sum_{j != i} C_ij z_j)) canceller output
   e_i = y_i - p_i                                 error on sync symbols
   C_ij <- C_ij - mu_i e_i conj(p_j)               sign-LMS on pilot signs

This is the transfer function of an FEQ on the canceller's output with
coefficients C'_ij = C_ij F_j / F_i. The pilot-sign update descends for every
pair only in this order.

1.1 Build Options
-----------------

The build options are package macros, set on the compiler command line. The
file lists in ``rtl/`` select the shipped builds.

.. table:: Build options

   ========================  =========  ======================================
   Macro                     Default    Meaning
   ========================  =========  ======================================
   CWK_VCE_NUM_LINES         16         Lines (16, 8, 4 or 2)
   CWK_VCE_MAX_TONES         2048       Largest tone count (power of two, 4 or more)
   CWK_VCE_JOIN_EN           1          Joining estimator
   CWK_VCE_FEQ_TRACK_EN      1          FEQ tracking
   ========================  =========  ======================================

The minimal build sets both options to 0. A tone takes G = ceil(NUM_LINES/4)
beats. With fewer than four lines a tone still takes one beat, and the sample
positions of missing lines leave as zero.

2 Ports
=======

All ports are synchronous to the rising edge of ``clk``. The widths are given
for the default build.

.. table:: Ports

   ===================  =====  ====  ============================================
   Port                 Dir    Bits  Function
   ===================  =====  ====  ============================================
   clk                  in     1     Clock, 575 MHz
   rst_n                in     1     Asynchronous reset, active low
   s_axis_tvalid        in     1     Ingress valid
   s_axis_tready        out    1     Ingress ready
   s_axis_tdata         in     128   Ingress beat, four samples
   s_axis_tuser         in     46    Ingress sideband (Section 3.2)
   s_axis_tlast         in     1     Last beat of the symbol
   m_axis_tvalid        out    1     Egress valid
   m_axis_tready        in     1     Egress ready
   m_axis_tdata         out    128   Egress beat, four samples
   m_axis_tuser         out    55    Egress sideband (Section 3.2)
   m_axis_tlast         out    1     Copy of the beat's ingress TLAST
   psel                 in     1     APB select
   penable              in     1     APB enable
   pwrite               in     1     APB write
   paddr                in     12    APB byte address
   pwdata               in     32    APB write data
   pstrb                in     4     APB write strobes
   pprot                in     3     APB protection, ignored
   prdata               out    32    APB read data
   pready               out    1     APB ready
   pslverr              out    1     APB error
   irq                  out    1     Interrupt, active high, level
   coef_ram_rd_en       out    1     Coefficient RAM read enable
   coef_ram_rd_addr     out    17    Coefficient RAM read address
   coef_ram_rd_data     in     128   Coefficient RAM read data, two cycles after the address
   coef_ram_wr_en       out    1     Coefficient RAM write enable
   coef_ram_wr_addr     out    17    Coefficient RAM write address
   coef_ram_wr_data     out    128   Coefficient RAM write data
   tap_ram_rd_en        out    1     Tap RAM read enable
   tap_ram_rd_addr      out    14    Tap RAM read address
   tap_ram_rd_data      in     128   Tap RAM read data, two cycles after the address
   tap_ram_wr_en        out    1     Tap RAM write enable
   tap_ram_wr_addr      out    14    Tap RAM write address
   tap_ram_wr_data      out    128   Tap RAM write data
   ===================  =====  ====  ============================================

The coefficient RAM address is ``log2(MAX_TONES) + log2(S)`` bits wide, where S
is the coefficient stride of Section 5.1. The tap RAM address is
``log2(MAX_TONES) + 3`` bits wide.

3 Stream Format
===============

3.1 Samples and Beats
---------------------

A sample is complex with 16-bit two's complement parts, the real part in bits
[15:0] and the imaginary part in bits [31:16]. A beat carries four samples.
Line 4b+k of line group b sits in bits [32k+31:32k]. A symbol of N tones is
sent tone by tone, and within a tone group by group, so it takes G x N beats.
TLAST is set on the last beat of tone N-1 and on no other beat.

3.2 Sideband
------------

The ingress TUSER fields are listed in the table below. The egress TUSER
repeats the ingress fields of the same beat in bits [45:0] and adds two fields.

.. table:: TUSER fields

   ===========  ========  =============================================================
   Field        Bits      Meaning
   ===========  ========  =============================================================
   symbol       [15:0]    Symbol index, constant within a symbol
   sync         [16]      Sync symbol, set exactly when symbol mod 2^SYNC_LOG2 is 0
   line_valid   [32:17]   Line-valid mask, bit i for line i, constant within a symbol
   tone         [43:33]   Tone index of the beat
   group        [45:44]   Line group of the beat
   bypass       [46]      Egress only. The beat left unchanged (Section 6)
   epoch        [54:47]   Egress only. Coefficient epoch tag of the beat (Section 8.5)
   ===========  ========  =============================================================

Every accepted ingress beat leaves as exactly one egress beat, in order, with
the same TUSER fields and TLAST.

4 Arithmetic
============

4.1 Convergent Rounding
-----------------------

``round(v, n)`` divides the integer v by 2^n and rounds to the nearest integer,
with ties going to the even integer. ``sat(v, w)`` clamps v to the range of a
w-bit two's complement number. Real and imaginary parts are treated
separately everywhere.

4.2 FEQ
-------

An FEQ tap is a 32-bit word with a 14-bit real mantissa mr in bits [13:0], a
14-bit imaginary mantissa mi in bits [27:14] and a 4-bit unsigned exponent e in
bits [31:28]. Its value is F = (mr + j mi) x 2^(e-24). Taps with mr = 4,096,
mi = 0 and e = 12 give unity, and e = 13 gives two.

With the FEQ enabled, line i of a beat is equalized as

.. code-block:: text

   P  = x_i x (mr + j mi)                 exact, 31-bit parts
   z_i = sat(round(P, 24 - e), 17)        per part

With the FEQ disabled, z_i = x_i. The FEQ enable is sampled at each symbol
boundary and holds for the symbol.

4.3 Canceller
-------------

A coefficient is a complex value with 16-bit parts in units of 2^-(15+s),
where s is the 3-bit scale of the tone's group (16 consecutive tones form a
group, tone t belongs to group floor(t/16)). For each output line i

.. code-block:: text

   A_i = sum over j != i of C_ij z_j      exact, 40-bit parts
   y_i = sat(z_i + round(A_i, 15 + s), 16)

A pair whose output line i or input line j is not effective for the symbol
(Section 7) adds zero, so a line that is not effective leaves with
y_i = sat(z_i, 16). The complex product is
(Cr zr - Ci zi) + j (Cr zi + Ci zr).

An output saturation is counted once for every output sample whose real or
imaginary part was clamped.

5 Memories
==========

Both SRAMs are 128-bit 1R1W memories outside the block. Read data appears on
``*_rd_data`` in the second cycle after the cycle in which ``*_rd_en`` and
``*_rd_addr`` are presented. A read of an address written in the same cycle
returns the old data. There is no write mask. The block drives both address
buses and enables from registers.

5.1 Coefficient RAM
-------------------

A tone takes W = G x (4G - 1) coefficient words (60 for 16 lines) at stride
S = 2^ceil(log2 W) (64 for 16 lines). Word w of tone t is at address
t x S + w. The lanes, the update pass and the zero fill never access the words
w >= W of a tone, and a host access reaches them like any other word. Lane k's
coefficient sits in bits [32k+31:32k] of a word, real part in the low half.

Word w = b x (4G-1) + c holds the coefficients that the lanes apply in cycle c
after beat b. For lane k let d = 4b + k, p = c if c < d and p = c + 1
otherwise. Then lane k's coefficient is C_ij with

.. code-block:: text

   i = 4 x floor(p / 4) + k         output line
   j = 4 x b + (p mod 4)            input line

For 16 lines, word 0 of a tone holds C_0,1, C_1,0, C_2,0 and C_3,0 in lanes 0
to 3. A lane slot whose output line i is at or above NUM_LINES is written as
read and never applied.

5.2 Tap RAM
-----------

The tap RAM holds two regions of MAX_TONES x 4 words. Region 0 holds the FEQ
taps, region 1 the sync-symbol error buffer.

.. table:: Tap RAM layout

   ========  ===================================  =====================================
   Region    Address                              Word
   ========  ===================================  =====================================
   0         t x 4 + b                            Taps of lines 4b to 4b+3, lane k in [32k+31:32k]
   1         MAX_TONES x 4 + t x 4 + b            Errors r of lines 4b to 4b+3, as samples
   ========  ===================================  =====================================

RAM contents are kept across a reset but are not trusted. Software writes a
line's taps before it sets FEQ_EN or brings the line into service.

5.3 Access Priorities
---------------------

The canceller's coefficient reads and the ingress's tap reads are served in
the cycle they are issued. The other clients share the remaining slots in the
order given below.

.. table:: RAM port priorities

   ===============  ===================================================
   Port             Order
   ===============  ===================================================
   Coefficient rd   canceller, update pass, host
   Tap rd           ingress, update pass, host
   Coefficient wr   commit burst, zero fill, host
   Tap wr           error buffer, commit, host
   ===============  ===================================================

After every tone the canceller leaves one cycle free on the coefficient read
port, so the update pass is served even when the source never pauses. The
canceller therefore takes at most W consecutive cycles of the coefficient read
port. A pass read request is granted in every cycle in which the canceller
does not take the port, so it waits at most W cycles, and host reads never
delay a pass. A host read takes a read slot only in a cycle in which neither
the canceller (or the ingress) nor the pass reads, so while a pass runs at full
load a host read can wait until the pass ends. A host access takes its slot
in the first cycle in which no client ahead of it takes the port and none of
the holds of Section 9.6 applies.

6 Framing Errors and Bypass
===========================

The ingress checks every beat against the symbol's expected sequence. A beat is
in error when any of these holds:

- its tone or group differs from the expected next tone and group;
- TLAST is set on a beat other than group G-1 of tone N-1, or is missing there;
- its symbol index, sync flag or line-valid mask differs from the symbol's
  first beat;
- its sync flag differs from ``symbol mod 2^SYNC_LOG2 == 0``, with the
  symbol's own sync period (Section 8.1).

Tones complete before the first error are cancelled normally. From the first
error to the end of the symbol, the beats of the tone in progress and all later
beats leave with their ingress data unchanged and the bypass flag set. The
symbol is counted once as malformed, raises the MALFORMED event and starts
no update pass other than a clearing one (Section 7.4).

A symbol ends at a beat with TLAST, or just before a beat of tone 0 and group 0
whose symbol index differs from the current symbol's, which then starts the
next symbol. A symbol cut short this way is malformed, and the beats of its
tone in progress leave bypassed. When the cutting beat follows the last beat of
a tone, the ingress holds it at the port with s_axis_tready low, ends the cut
symbol and accepts the beat as it would a first beat behind TLAST (Section
7.1). A beat that cuts a symbol short inside a tone can be accepted at once and
then waits in the ingress for the end of the cut symbol. The ingress can end
the cut symbol while the cutting beat waits at the port, so beats of the cut
symbol can leave before that beat is accepted. A symbol whose first
beat is not tone 0, group 0 is malformed from its first beat. So a missing
beat, an extra beat, an early or missing TLAST, a wrong tone or group, a
changed mask or index, or a false sync flag never misaligns later symbols.

Symbol indices need not be consecutive. The tone count N and the FEQ enable
in force are latched at each symbol boundary.

7 Lines
=======

7.1 States and the Effective Set
--------------------------------

Each line has a state (IDLE, JOINING, ACTIVE or FROZEN) and a software mask bit.
A line is effective for a symbol when it is ACTIVE, unmasked and set in the
symbol's line-valid mask. Reset puts every line in IDLE and clears every mask
bit. Lines at or above NUM_LINES stay IDLE and are never effective.

The symbol boundary is the cycle in which the first beat of a symbol passes
the ingress checks. The ingress holds the first beat at the port, with
s_axis_tready low, while the lanes finish earlier tones, while the previous
symbol's collapse counts are not yet final and while a commit of tone 0 is
pending (Section 8.5). This applies behind TLAST and behind the last beat of a
tone whose symbol the first beat cuts short (Section 6). The boundary is then
exactly the cycle after the beat's acceptance when every beat of the earlier
symbols has been accepted at the egress port. While beats of earlier symbols
are still inside the block, the first beat also waits for G free entries of
the block's egress order buffer (one entry for a beat that leaves bypassed),
so the boundary can come later, and its cycle is then free. It is never the
acceptance cycle itself. The effective set is formed at the boundary and holds
for the whole symbol.

7.2 Commands
------------

Software writes a command and a 16-bit line set to LINE_CMD. A command is
checked against each line's state, including operations already pending, in
the cycle after the access phase of its write. The check follows the symbol
boundary and any collapse of that cycle. The command then acts at the next
symbol boundary, which is the first boundary two or more cycles after the
access phase. A command that names a line for which the command is illegal, or
a line that already has an operation of the same kind pending (state or mask),
is refused whole. It then raises the CMD_ERROR event and changes nothing.
The event is raised in the second cycle after the access phase, so a read of
EVENT_STATUS whose setup phase is three or more cycles after the access phase
shows the bit, an earlier one does not, and ``irq`` follows one cycle later. Line
bits at or above NUM_LINES are ignored, and a command that names no other line
is legal and has no effect. A LINE_CMD write refused with PSLVERR (Section 9.3)
is not a command and raises no event.

.. table:: Line commands

   ======  =======  =========================  ======================================
   Op      Name     Legal from                 Effect at the boundary
   ======  =======  =========================  ======================================
   0       JOIN     IDLE, FROZEN               Line joins the next join batch
   1       REJOIN   IDLE, FROZEN               ACTIVE, with the coefficients in RAM
   2       LEAVE    ACTIVE, JOINING            FROZEN, coefficients kept
   3       MASK     any                        Mask bit set
   4       UNMASK   any                        Mask bit cleared
   ======  =======  =========================  ======================================

JOIN is refused while FEQ_EN is 0. JOIN and REJOIN are refused while a join
batch runs, and for a line that waits for its fold or is being folded (Section
8.8). These refusals apply also to a command that names no line. Join
batches and row clears are specified in Section 7.4 and the
joining estimator in Section 8.7. A JOINING line that receives LEAVE goes to
IDLE instead (Section 7.4).

7.3 Leaving in Disorder
-----------------------

When the robustness monitor finds that a line has left in disorder, an ACTIVE
line goes to FROZEN in the next cycle and raises LEAVE_DISORDER. Its
coefficients and its mask bit are kept, and it stays in the effective set
until the next symbol boundary. A finding in the cycle of a symbol boundary
takes effect before that boundary forms its effective set. A finding for an
IDLE or FROZEN line changes nothing. An operation pending for the line still
acts at the boundary, so a pending LEAVE leaves it FROZEN and a pending MASK
sets its mask bit.

A line that goes from ACTIVE to FROZEN, by LEAVE or by leaving in disorder,
enters the fold set, and a fold pass later corrects the entries between the
remaining lines (Section 8.8).

7.4 Join Batches and Row Clears
-------------------------------

JOIN takes its lines to JOINING at the boundary, and they form the join
batch. The batch runs while any line is JOINING, from that boundary until it
becomes ACTIVE or its last JOINING line leaves it. A JOIN that is still
pending is not a running batch, so a second JOIN accepted before the same
boundary joins the same batch. The batch collects its estimates on
the sync symbols that follow (Section 8.7). When the update pass that
completes the batch ends, every JOINING line becomes ACTIVE and JOIN_DONE is
raised at the boundary of the first symbol whose first beat is accepted after
the pass's last commit write, in cycle w + 1 or later with w as in Section
8.2. A first beat accepted earlier and held at the ingress keeps the lines
JOINING for its symbol. The operations pending for that
boundary act first, so a JOINING line with a pending LEAVE goes to IDLE and is
not activated. JOIN_DONE is raised only when a line becomes ACTIVE.

The joining set of a symbol holds the JOINING lines that are set in its
line-valid mask. A symbol runs a batch when any line is JOINING after its
boundary. The joining set and this batch flag are formed at the boundary with
the effective set and hold for the whole symbol, and the batch flag selects
CLIP_JOIN (Section 8.2) and BATCH_SHIFT (Section 8.4) for the symbol.

A JOINING line that receives LEAVE, or that the monitor finds collapsed, goes
to IDLE and leaves the batch. When the last one leaves, the batch ends, and a
later JOIN starts a new batch. A collapse of a JOINING line raises no
LEAVE_DISORDER. Its row and column are then cleared: the line enters the clear
set, and the next update pass writes zero to every entry (i, j) whose i or j is
in the clear set. The pass takes the clear set as it is at the end of the sync
symbol, which includes a collapse found on the symbol's last tones and excludes
the operations of the next boundary, and those lines leave the clear set when
the pass ends. A sync symbol that ends while the clear set is not empty starts
a pass even when it has no accepted row or is malformed, and such a pass moves
nothing else. The pass of a malformed symbol covers the tone count latched at
its boundary and never completes a batch. An overrun sync symbol starts no
pass. REJOIN and JOIN of a line in the clear set are refused with CMD_ERROR
until its clearing pass ends. The later passes of the batch still write the
line's column in the joiners' rows (Section 8.7), so a line that left a batch
returns by JOIN, and REJOIN would bring it back with a partial estimate.
Membership of the clear set does not show in LINE_PENDING.

Without the joining estimator (CWK_VCE_JOIN_EN = 0), no line is ever
JOINING. JOIN puts its lines in the clear set at the boundary and leaves their
state as it is. Each becomes ACTIVE, and JOIN_DONE is raised, at the boundary
of the first symbol whose first beat is accepted after the last commit write
of the pass that cleared it, so tracking starts from zero. JOIN and REJOIN of such a line stay refused until it is ACTIVE.

8 Coefficient Updates
=====================

8.1 Pilots
----------

A symbol is a sync symbol when its first beat carries the sync flag. The pilot
of line i on tone t of a sync symbol is p_i = A w_i(k) q(t), with
A = 2^PILOT_SHIFT. w_i(k) is entry (i, k) of the 16 by 16 Sylvester
Walsh-Hadamard matrix, -1 when the number of set bits of i AND k is odd and +1
otherwise. The Walsh index k is bits [SYNC_LOG2+3:SYNC_LOG2] of the symbol
index.

The sync period of a symbol is the value of SYNC_PERIOD in the cycle its first
beat is accepted at the port. A write takes effect at the end of its access
phase, so a first beat accepted in the access phase cycle still takes the old
period. The sync flag check of every beat of the symbol (Section 6), its Walsh
index and the fold boundary test (Section 8.8) all use this one value.

q(t) = qr + j qi with qr, qi in {+1, -1} comes from a 23-bit Fibonacci LFSR
with polynomial x^23 + x^18 + 1. At tone 0 of every sync symbol the state is
loaded with PILOT_SEED. A step shifts the state left by one and inserts
state[22] XOR state[17] at bit 0, and that inserted bit is the step's output.
Tone t takes steps 2t+1 and 2t+2. Output 1 of the first gives qr = -1, output
1 of the second gives qi = -1.

PILOT_SEED, PILOT_SHIFT, CLIP_TRACK and CLIP_JOIN are read while the errors
of a sync symbol are formed, so software must change them only between sync
symbols.

8.2 Errors
----------

For every line and every cancelled tone of a sync symbol

.. code-block:: text

   e_i  = y_i - p_i                          17-bit parts
   r_i  = sat(e_i conj(q(t)), L)             stored in region 1
   L    = CLIP_JOIN while a join batch runs, else CLIP_TRACK
   E_i  = sum over tones of (er^2 + ei^2)    error energy, 48 bits
   S_i  = sum over tones of (yr^2 + yi^2)    output power, 48 bits

where y_i is the canceller output of Section 4.3 and sat(v, L) clamps each part
to [-L, L]. The error word of tone t and group b holds r of lines 4b to 4b+3
as samples and is written once, at address MAX_TONES x 4 + t x 4 + b. Errors
are stored for every line, effective or not. The samples and sums of lines at
or above NUM_LINES are zero. Neither sum can overflow, because a tone adds
less than 2^33 to E_i and at most 2^31 to S_i.

The cancelled tones of a symbol are those completed before its first framing
error (Section 6). A malformed sync symbol stores the errors of its cancelled
tones, and its sums cover only those tones. The effective and joining sets of
the sync symbol, which hold for the whole symbol (Section 7.1), are latched
with its sums.

A sync symbol overruns when an update pass that comes before it has not
ended by the cycle in which its first beat is accepted on s_axis. A pass comes
before the symbol when the verdict of an earlier sync symbol starts it
(Sections 8.3 and 7.4), or the fold boundary of an earlier symbol (Section
8.8), whether or not it has started in that cycle. A sync-flagged symbol at a
fold boundary is malformed, and it also overruns when its own boundary starts
a fold. A pass ends in the cycle of
its last commit write, which is the coefficient RAM write of word W - 1 of
tone N - 1, with N the tone count of the pass. With a the cycle in which
s_axis_tvalid and s_axis_tready are both high for the first beat, and w the
cycle in which coef_ram_wr_en is high for that last write, the symbol overruns
when a <= w and does not overrun when a >= w + 1. A pass that has not started
by cycle a ends later, so the symbol overruns. The outcome therefore follows
from the two port events and the verdicts, and no register needs to be read.

An overrun symbol raises the SYNC_OVERRUN event once and is counted, none of
its errors are stored, and it starts no pass. SYNC_OVERRUN is raised when the
symbol's first tone, cancelled or abandoned, leaves the lanes, or at the
symbol's end if no tone entered the lanes. Its sums are still formed, so
its power still updates P_i. Because the errors of a symbol that does not
overrun are written only after every earlier pass has ended, a pass always
reads the errors of the one sync symbol that started it.

8.3 Verdict, Impulse Gate and Collapse
--------------------------------------

At the end of a sync symbol every line gets a verdict. Row i qualifies when
the symbol was well formed, had no overrun, and line i was effective or
joining. A qualifying row is accepted when its line is seeded and the impulse
gate does not refuse it. ACCEPTED_COUNT counts a line's accepted rows and
GATED_COUNT the rows that the gate refused.

The gate works in a log2 domain with quarter steps. For E > 0 whose highest
set bit is bit l, L(E) = 4l + f, where f is the two-bit value of bits l-1 and
l-2 of E for l >= 2 and 0 for l < 2. L(0) = 0. Each line keeps its leaky
average A_i of accepted energies in this domain, as an 11-bit value in units
of 1/32 of a log2 step (eight units per quarter step). A row of a seeded line
is gated when

.. code-block:: text

   8 L(E_i) > A_i + 8 MARGIN

MARGIN is GATE[7:0], 16 by default, which is 12 dB. PERSIST is GATE[11:8], 4
by default. Each qualifying row updates its line as shown in the table below,
where the run count r counts consecutive gated rows of the line and the seed
S_i keeps the lowest energy of the seeding rows. A row that does not qualify
changes nothing.

.. table:: Gate update of a qualifying row

   ========  ========================  ========  ==========================================  ======
   Line      Condition                 Row       Update                                      New r
   ========  ========================  ========  ==========================================  ======
   Unseeded  First row since restart   Seeding   S_i = E_i                                   0
   Unseeded  Second row                Seeding   S_i = min(S_i, E_i)                         0
   Unseeded  Third row                 Seeding   A_i = 8 L(min(S_i, E_i)), line seeded       0
   Seeded    Not gated                 Accepted  A_i = A_i + floor((8 L(E_i) - A_i) / 8)     0
   Seeded    Gated, r + 1 < PERSIST    Gated     A_i = A_i + MARGIN                          r + 1
   Seeded    Gated, r + 1 = PERSIST    Gated     A_i = 8 L(E_i)                              0
   ========  ========================  ========  ==========================================  ======

The average is kept in the log domain because a linear average is lifted by
about 11 dB by one impulse accepted while the error floor still falls, after
which 20 dB impulses pass the 12 dB margin. In the log domain an accepted
impulse moves the average by at most an eighth of its excess.

The first average of a line is thus the lowest energy of three sync symbols,
and an impulse in one of them is not taken as the floor. A lasting rise of the
error floor is gated PERSIST times and then becomes the new average.

A gated row that does not complete a run enters the average as if its energy
were clipped to the threshold, A_i + floor((A_i + 8 MARGIN - A_i) / 8), which
is A_i + MARGIN. The average thus rises by an eighth of the margin per gated
row (1.5 dB at the default margin). This is needed while lines join. An
in-service line's error then carries the joiners' uncancelled pilots, and with
two or more joiners its energy alternates with the Walsh index, because the
cross term of two joiners follows the Walsh row that is the XOR of their rows.
Each accepted low-energy row breaks the run of gated rows, so without the rise
the average would never reach the new floor and the row would be refused on
every other index for the whole batch. With the rise the average settles about
10.5 dB above the low level of a lasting alternation, so an alternating rise
of up to about 22.5 dB is followed. Impulses 20 dB above the floor on 10 % of
sync symbols lift the average by less than 1 dB, so they are still refused. A_i
stays within its 11 bits, because a gated row has A_i + MARGIN < 8 L(E_i) <=
1,528.

Every line restarts after reset and whenever the effective or joining set of
a well-formed sync symbol, overrun or not, differs from that of the previous
well-formed sync symbol. The restart comes before the symbol's rows are
judged. It clears A_i, S_i and r and leaves the line unseeded. A malformed sync
symbol neither restarts the lines nor becomes the previous symbol.

GATE is read when the verdict is formed, a few cycles after the end of the
sync symbol, so software must change it only between sync symbols.

The running power estimate P_i of a line is updated on every well-formed sync
symbol in which the line was effective or joining, including one that
overran. With N the symbol's tone count and n = ceil(log2 N), which is 0 for
N = 1,

.. code-block:: text

   M_i = floor(S_i / 2^n)
   P_i = M_i                                 first update of the line after reset
   P_i = P_i + floor((M_i - P_i) / 8)        later updates

P_i is a 32-bit unsigned value. M_i never exceeds 2^31 and P_i stays between
its old value and M_i, so neither needs saturation. The update pass of a sync
symbol uses P_i as updated by that symbol.

On every symbol, malformed or not, the monitor counts for each line the
cancelled tones whose output power yr^2 + yi^2 is below COLLAPSE_THRESH,
compared as unsigned 32-bit values. Effective lines are counted on every
symbol, the lines of the joining set on sync symbols only, and other lines
never. When the
count of a line reaches a quarter of the symbol's tone count N, that is
4 x count >= N with N as latched at the symbol boundary, the line has left in
disorder (Section 7.3). This is found once per line and symbol, always before
the next symbol boundary, so a count that crosses a quarter on the last tone
still keeps the line out of the next symbol's effective set.
COLLAPSE_COUNT holds a line's count of the last symbol, loaded at the end of
every symbol. COLLAPSE_THRESH is read as each tone's results arrive, so
software must change it only between symbols.

8.4 Update Pass
---------------

A well-formed sync symbol with at least one accepted row starts one update
pass over its N tones in ascending order. The pass reads each tone's
coefficient and error words in free read slots, computes the new words and
commits them. For tone t in group scale s, entry (i, j) with i != j changes
only when row i is accepted and both lines were effective in the sync
symbol:

.. code-block:: text

   r'   = sat(r_i, CLIP_TRACK)
   u    = w_j(k) r'
   n    = 16 + s - STEP_EXP_i - floor(lead(P_i) / 2) - (BATCH_SHIFT if a batch runs)
   D    = u x 2^n                  n >= 0
   D    = round(u, -n)             n < 0
   C   <- sat(C - floor(C / 2^LEAK_SHIFT) - D, 16)     LEAK_SHIFT > 0
   C   <- sat(C - D, 16)                               LEAK_SHIFT = 0

lead(P) is the position of the highest set bit of P, and 0 for P = 0. Every
other entry is written back unchanged. The pass ends after its last tone is
committed.

STEP_EXP, BATCH_SHIFT, LEAK_SHIFT, CLIP_TRACK and PILOT_SHIFT are sampled
when a pass starts and hold for the whole pass. The group scales are read
tone by tone.

8.5 Epochs and Atomic Commit
----------------------------

The epoch counter E counts finished passes modulo 256 and is 0 after reset. A
tone is in flight from the cycle its first beat passes the ingress checks until
the canceller issues its last coefficient read or abandons it. A commit of tone
t writes all of its coefficient words on consecutive cycles and starts only in
a cycle in which t is not in flight. While a commit of t is pending, the first
beat of tone t is held at the port with s_axis_tready low, so it is accepted
at the earliest in the cycle after the commit's last write. A commit of
t requested while a first beat of t has been accepted and has not yet passed
the checks becomes pending only after the beat has passed them, and it then
waits until t leaves flight. The exceptions are a first beat that waits for
a free egress order entry and a beat behind the first beat of a symbol cut
short inside a tone (Section 6). There the commit becomes pending and the beat
waits for it. So every tone reads its taps and coefficients from one epoch.

A tone's epoch tag is fixed when its first beat passes the checks. While pass
E+1 runs, the tag is E+1 if the tone has already been committed in this pass
and E otherwise. Beats of a tone that a later error aborts leave bypassed with
the tone's tag. Beats bypassed at the checks carry the value of E when they
pass the checks.

8.6 FEQ Tracking
----------------

With FEQ tracking built in (CWK_VCE_FEQ_TRACK_EN), the update pass also moves
the tap of every line that is effective and accepted in the sync symbol. With
m the tap's complex mantissa, e its exponent and u = w_i(k) r_i, the new
mantissa is

.. code-block:: text

   m <- sat(m - round(m u, PILOT_SHIFT + 1 + FEQ_MU_SHIFT), 14)

where m u is the exact complex product. The exponent is kept. The error
buffer holds r_i clipped at the level in force when it was stored, so no
further clip is applied. The taps of other lines are written back unchanged.
The G tap words of a tone are written during the tone's commit, so a tone
reads its taps and its coefficients from the same epoch. FEQ_MU_SHIFT is
sampled when the pass starts. Without FEQ tracking the taps change only
through the host RAM window.

8.7 Joining Estimator
---------------------

With the joining estimator built in (CWK_VCE_JOIN_EN), the update pass sums,
for every entry that involves a joining line, the correlation of one whole
Walsh period in the entry's own coefficient RAM slot. The canceller does not
apply these slots, because a joining line is not effective.

Every row i keeps a 16-bit record of the Walsh indices it has contributed. All
records are cleared when a batch starts. A sync symbol adds to the records
only when its line-valid mask holds every line that is JOINING at its end. Its
pass restarts the batch's estimates, and takes every record as empty, when its
tone count differs from that of the batch's last pass that added to the
records, or when a zero fill (Section 11) has been running at any time since
that pass started. So every tone in use at the batch's end takes its sums over
the same sync symbols. On such a sync symbol with index k, row i contributes
when it is accepted, i is effective or joining, and bit k of its record is
clear. For tone t with group scale s, each entry (i, j) with i != j and i or j
in the joining set J of the sync symbol is then updated as

.. code-block:: text

   S    = 0 if the record of row i is empty, else the slot's value
   S'   = S + w_j(k) r_i                   per part, modulo 2^16
   n    = 10 + s - PILOT_SHIFT
   C    = sat(-S' x 2^n, 16)               n >= 0
   C    = sat(round(-S', -n), 16)          n < 0

where S and S' are read as 16-bit two's complement parts and r_i is the
stored error, without the tracking clip. When the contribution completes the
row's record (all 16 bits set), the slot is written with C, the estimate.
Otherwise it is written with S'. Entries of a row that does not contribute
are written back unchanged, apart from the zeros of a completing pass below.
After the pass the records of the contributing
rows take bit k.

The pass completes the batch when, after its record update, every row in the
sync symbol's effective and joining sets and every line that is JOINING at the
end of the sync symbol has a complete record, or when it is the 48th pass of
the batch that can update the records (three Walsh periods). These are the
passes of well-formed sync symbols that end with some line JOINING, including
a pass that only clears and a pass whose mask leaves out a JOINING line,
counted from the batch start. The second case bounds a batch whose row the
impulse gate keeps refusing on some Walsh indices, for example when the
joiners' pilots make an in-service line's error energy alternate by more than
the margin. The end of the sync symbol is the one that fixes the clear set
(Section 7.4), so a line that has left the batch by then is not counted. A
JOINING line that is not set in the sync symbol's line-valid mask is not in
its joining set, and the symbol adds to no record, so the line keeps the batch
running until later sync symbols complete the records or the batch reaches its
48th pass. A LEAVE of that line lets the other joiners complete. In a
completing pass, every entry (i, j) with i != j, i or j JOINING at the end of
the sync symbol, and a row i whose record is not complete is written as zero.
This includes the entries of IDLE and FROZEN lines against the joiners. A line
that becomes ACTIVE therefore holds, against every line that is ACTIVE at the
end of the batch, only estimates formed over one whole Walsh period of this
batch, or zero. Entries between two effective lines take the tracking step of
Section 8.4 with BATCH_SHIFT while a batch runs.

The records and the completion follow the order of sync symbols and batch
starts. A pass updates the records, and can complete a batch, only when some
line was still JOINING at the end of its sync symbol. A batch that starts
while a pass runs finds every record empty, and that pass completes no batch.
A malformed symbol's pass changes no record.

An entry whose i or j is in the pass's clear set is written as zero, which
takes precedence over every other update. Slots whose output or input line is
at or above NUM_LINES are written as read.

8.8 Leave Fold
--------------

The canceller of a full set of lines also removes the second-order crosstalk
that reaches line i through the receiver of line L, by the product of the
entries (i, L) and (L, j). When L leaves the effective set these paths are no
longer cancelled, and the remaining lines would need many tracking updates to
absorb them. A fold pass therefore applies the rank-one downdate of the
coefficient matrix that removes L exactly to second order.

A line enters the fold set when it goes from ACTIVE to FROZEN (Section 7.3) and
leaves it when its fold is taken. Reset empties it. JOIN and REJOIN of a line
in the fold set, or of the line of a running fold pass, are refused with
CMD_ERROR.

A fold is taken at a fold boundary, which is the boundary of a symbol whose
index modulo the sync period in force is a nonzero multiple of 8. Symbol
indices need not be consecutive (Section 6), so a fold boundary can follow a
sync symbol at once. At a fold boundary, after its operations have acted, the
lowest line L of the fold set is noted with the set A of the other lines that
are ACTIVE or FROZEN, masked or not, and the tone count applied at that
boundary. The fold is taken when no update pass that comes before the symbol
(Section 8.2) is still to end when the symbol's first beat is accepted. With a
the cycle in which that beat is accepted on s_axis and w the cycle of the last
commit write of such a pass, the fold is taken when a >= w + 1 for every such
pass. When a <= w, or when such a pass has not started by cycle a, the fold
waits for a later fold boundary. A fold is therefore taken exactly when a sync
symbol whose first beat was accepted in cycle a would not overrun. A sync
symbol whose verdict starts no pass does not hold the fold back.

The block waits for the verdicts still on their way before it decides, so a
fold is taken at most five cycles after the boundary, and L leaves the fold
set in that cycle. A LINE_FOLD read, or a JOIN or REJOIN of L, that falls in
those cycles can find L in the fold set or not. When A holds fewer than two
lines, the taken line leaves the fold set, no pass runs, and the next line of
the fold set waits for a later fold boundary. Otherwise the fold pass starts
and covers the noted tone count. For tone t in group scale s, every entry
(i, j) with i != j and both i and j in A is written as

.. code-block:: text

   P    = C_iL x C_Lj                     exact complex product of 16-bit parts
   C   <- sat(C - round(P, 15 + s), 16)   per part

where C_iL and C_Lj are the entries of tone t as the pass reads them, and
round is the convergent rounding of Section 4.1. Every other entry is written
back unchanged, including the row and column of L, which stay frozen for a
later REJOIN. FROZEN lines are folded too, so that a line that rejoins later
finds entries that match the lines left.

A fold pass reads no error word, writes no tap word, and changes no Walsh
record, clear set, batch or gate average. It is an update pass for the epoch
counter, PASS_COUNT, STATUS bit 1, the EPOCH event, sync overruns (Section
8.2), atomic commit (Section 8.5), host access (Section 9.6) and tone count
changes (Section 11). The pass reads the group scales tone by tone, so software
must not write TONE_SCALE while a pass runs. A sync symbol whose first beat is
accepted before a fold pass ends overruns and starts no pass, so a fold pass
never meets the pass of a sync symbol. With consecutive indices a fold
boundary lies 8 symbols from the sync symbols around it. A fold pass reads
each tone twice, so at full load it lasts about 12 symbols, and with a sync
period of 16 it overlaps the next sync symbol, which then overruns.

The fold corrects the crosstalk between the lines in A, but the direct gain of
line j in A still changes by the product of its entries (j, L) and (L, j),
because the fold writes no tap. FEQ tracking removes this error. REJOIN does
not reverse a fold, so a line that rejoins starts with second-order errors that
tracking removes. LINE_FOLD (Section 9.2) shows the fold set.

9 Registers
===========

9.1 Access
----------

The APB4 slave answers every access in the first cycle of its access phase
with PREADY high. PREADY is low while the block is in reset and in the first
cycle after it, so an access phase that is already waiting when reset ends
completes in the second cycle. A read returns the register's value in the cycle
before PREADY rises, which is the setup phase or, for an access phase that
waited across the end of reset, the first cycle after reset. A write takes
effect at the end of its access phase.

Registers are decoded on PADDR[11:2], and an address with PADDR[1:0] not zero
is unmapped. PSLVERR is raised for unmapped addresses, writes to read-only
registers and refused writes. A refused write changes nothing and raises no
event. Writes honour PSTRB byte by byte, and the checks of Section 9.3 apply to
the register value after the enabled bytes are merged. LINE_CMD and HOST_CMD
refuse a write with any strobe low. A write to EVENT_STATUS or COUNTER_CLEAR
acts only on the bits of enabled bytes. Reserved bits read as 0 and ignore
writes. Reads of write-only registers return 0. PPROT is ignored.

9.2 Register Map
----------------

The registers are listed in the table below. Access RW is read-write, RO
read-only, WO write-only and W1C write-one-to-clear.

.. table:: Register map

   =======  ================  ======  ==============  ==========================================
   Offset   Name              Access  Reset           Function
   =======  ================  ======  ==============  ==========================================
   0x000    ID                RO      0x5643_4531     Block identifier
   0x004    BUILD             RO      build           Build options (Section 9.3)
   0x008    CTRL              RW      0x0000_0000     Bit 0 FEQ_EN
   0x00C    COUNTER_CLEAR     WO      0               Bit 0 clears the block counters
   0x010    TONE_COUNT        RW      MAX_TONES       [11:0] tone count N requested
   0x014    STATUS            RO      0               Bit 0 zero fill, 1 pass, 2 host busy, 3 batch flag of the symbol
   0x018    TONE_COUNT_CUR    RO      MAX_TONES       [11:0] tone count applied at the next boundary
   0x01C    SYNC_PERIOD       RW      8               [3:0] SYNC_LOG2, 4 to 12
   0x020    PILOT_SHIFT       RW      12              [3:0] PILOT_SHIFT, 0 to 14
   0x024    PILOT_SEED        RW      0x7F_FFFF       [22:0] PRBS seed, not zero
   0x028    LINE_CMD          WO      0               [15:0] line set, [18:16] op
   0x02C    LINE_STATE        RO      0               Two bits per line, line i in [2i+1:2i]
   0x030    LINE_MASK         RO      0               Mask bit per line
   0x034    LINE_EFFECTIVE    RO      0               Effective set of the current symbol
   0x038    LINE_PENDING      RO      0               Lines with an operation pending
   0x03C    LINE_FOLD         RO      0               [15:0] fold set (Section 8.8)
   0x040    EVENT_STATUS      W1C     0               Event bits (Section 9.4)
   0x044    EVENT_ENABLE      RW      0               Event enables, same bits
   0x060    HOST_ADDR         RW      0               [16:0] word address, bit 31 RAM (1 tap)
   0x064    HOST_CMD          WO      0               Bit 0 write (1) or read (0), starts the access
   0x068    HOST_STATUS       RO      0               Bit 0 busy, bit 1 done
   0x070    HOST_WDATA0-3     RW      0               Write word bits [31:0] to [127:96]
   0x080    HOST_RDATA0-3     RO      0               Read word bits [31:0] to [127:96]
   0x0A0    SYMBOL_COUNT      RO      0               Symbols started
   0x0A4    MALFORMED_COUNT   RO      0               Malformed symbols
   0x0A8    OVERRUN_COUNT     RO      0               Sync overruns
   0x0AC    PASS_COUNT        RO      0               Finished update passes
   0x0B0    LANE_BUSY_COUNT   RO      0               Cycles in which the lanes take a coefficient word: 4G - 1 for every beat that enters the lanes, effective pairs or not, and for an abandoned tone the words read before it was abandoned
   0x0B4    CYCLE_COUNT       RO      0               Cycles since reset or clear
   0x0B8    SAT_COUNT         RO      0               Saturated output samples
   0x0BC    EPOCH             RO      0               [7:0] epoch counter E
   0x0C0    STEP_EXP0-3       RW      0x1414_1414     [8q+4:8q] STEP_EXP of line 4n+q, n = register
   0x0D0    UPDATE_CTRL       RW      0x0008_0004     [3:0] BATCH_SHIFT, [11:8] LEAK_SHIFT, [19:16] FEQ_MU_SHIFT
   0x0D4    CLIP_TRACK        RW      0x0400          [14:0] tracking clip level
   0x0D8    CLIP_JOIN         RW      0x3FFF          [14:0] joining clip level
   0x0DC    GATE              RW      0x0000_0410     [7:0] margin in quarter log2 steps, [11:8] persistence 1 to 15
   0x0E0    COLLAPSE_THRESH   RW      0x0001_0000     Collapse threshold on output power
   0x100    TONE_SCALE0-15    RW      0               [4g+2:4g] scale s of tone group 8n+g
   0x200    LINE_STATS        RO      0               Per-line statistics (Section 9.5)
   =======  ================  ======  ==============  ==========================================

The counters are 32 bits wide, wrap, and are cleared by reset and by
COUNTER_CLEAR. A clear in the same cycle as an increment wins. SAT_COUNT adds
the number of output samples saturated in a cycle, up to four.

STEP_EXP fields of lines at or above NUM_LINES, and TONE_SCALE fields of tone
groups at or above MAX_TONES/16, are reserved. The registers themselves stay
mapped.

UPDATE_CTRL's reset value gives BATCH_SHIFT 4, LEAK_SHIFT 0 (no leakage) and
FEQ_MU_SHIFT 8.

9.3 Refused Writes
------------------

The writes in the table below are refused with PSLVERR and change nothing.

.. table:: Refused writes

   ===============  ================================================================================
   Register         Refused when
   ===============  ================================================================================
   TONE_COUNT       value 0 or above MAX_TONES, a zero fill is running, or a raised count is pending
   SYNC_PERIOD      SYNC_LOG2 below 4 (a period under 16 symbols) or above 12
   PILOT_SHIFT      value 15
   PILOT_SEED       value 0
   LINE_CMD         op above 4, or a strobe low
   HOST_CMD         an access is busy, the address is outside the RAM, or a strobe low
   GATE             persistence 0
   TONE_SCALE0-15   any line is JOINING or ACTIVE
   ===============  ================================================================================

A count that starts a zero fill (Section 11) is pending from its write until
the cycle after TONE_COUNT_CUR first shows it. The zero fill, a busy host
access and the scale lock are judged in the access phase, the other checks on
the value written.

HOST_CMD accepts every coefficient address below MAX_TONES x S, including the
words at or above W of a tone (Section 5.1).

BUILD holds NUM_LINES in [4:0], MAX_TONES in [20:8], JOIN_EN in bit 24 and
FEQ_TRACK_EN in bit 25.

9.4 Events and Interrupt
------------------------

An event sets its EVENT_STATUS bit. A write of 1 clears the bit, and an event
in the same cycle as the clear leaves the bit set. ``irq`` is the OR of
EVENT_STATUS AND EVENT_ENABLE, registered, so it follows both registers by one
cycle.

.. table:: Events

   =====  ===============  ==========================================================
   Bit    Name             Raised when
   =====  ===============  ==========================================================
   0      MALFORMED        a symbol is found malformed
   1      CMD_ERROR        a line command is refused
   2      SYNC_OVERRUN     a sync symbol starts while a pass runs
   3      EPOCH            an update pass ends
   4      LEAVE_DISORDER   an ACTIVE line has left in disorder (Section 7.3)
   5      JOIN_DONE        a join batch has become ACTIVE (Section 7.4)
   6      HOST_DONE        a host RAM access has completed
   7      OUTPUT_SAT       an output sample saturated
   =====  ===============  ==========================================================

9.5 Line Statistics
-------------------

Line i's statistics sit at 0x200 + 0x20 x i. Offsets 0x18 and 0x1C of each
line are unmapped, and the statistics of lines at or above NUM_LINES read 0.

.. table:: Line statistics

   ======  ===============  ==================================================
   Offset  Name             Value
   ======  ===============  ==================================================
   0x00    ENERGY_LAST      Error energy E_i of the last sync symbol, bits [47:16], saturating
   0x04    ENERGY_AVG       Gate average A_i in 1/32 log2 steps, bits [10:0]
   0x08    GATED_COUNT      Rows refused by the impulse gate
   0x0C    ACCEPTED_COUNT   Accepted rows
   0x10    COLLAPSE_COUNT   Tones under the collapse threshold in the last symbol
   0x14    POWER_EST        Running power estimate P_i
   ======  ===============  ==================================================

ENERGY_LAST is loaded for every line at the end of each well-formed sync
symbol, overrun or not, and a malformed sync symbol leaves it unchanged.

9.6 Host RAM Access
-------------------

Software writes HOST_ADDR and, for a write, HOST_WDATA0 to HOST_WDATA3, then
writes HOST_CMD. HOST_STATUS shows busy until the access completes, then done,
which stays set until the next HOST_CMD. A read's data is then in HOST_RDATA0
to HOST_RDATA3, and a write leaves them unchanged. Completion also raises
HOST_DONE. HOST_CMD takes its address and data from HOST_ADDR and HOST_WDATA0
to HOST_WDATA3 as they are at its access phase, so software may set up the
next access while one is busy. An address is outside the RAM at or above
MAX_TONES x S words for the coefficient RAM and MAX_TONES x 8 words for the
tap RAM. A host write to a coefficient word of a tone that is in flight, or
that the running pass has read and not yet committed, waits until the tone
leaves flight and its commit ends, so the host value is the one that stays.
The write also waits while the pass requests a read of a coefficient word of
its tone, and in the cycle after such a request, because a tone counts as read
only from the cycle after its first read is granted. A pass read request waits
only for the canceller's reads, which take at most W consecutive cycles
(Section 5.3), so this hold lasts at most W + 1 cycles at a time. A host
write to a tap word of region 0 likewise waits while its tone is in flight or
has a pending commit, and, with FEQ tracking, while a pass runs that has not
yet committed the tone and the tone lies less than three tones past the last
tone whose first coefficient read the pass has been granted. The pass reads a
tone's taps at most two tones ahead of its coefficient words, so this window
holds every tone whose taps it has read.

A host coefficient write also gives way to every write of a zero fill (Section
11), which writes W words for each added tone, so it can wait for up to
MAX_TONES x W fill writes. A host access waits for nothing else. It takes its
RAM slot in the first cycle in which none of these holds applies and no client
ahead of it takes the port (Section 5.3). The slot is never earlier than the
second cycle after the HOST_CMD access phase. A write is presented at the RAM
port in the cycle after its slot and completes in that cycle. A read presents its
address in the cycle after its slot and completes in the cycle after its data
returns, four cycles after the slot.

Every beat of a tone that is in flight at the HOST_CMD access phase therefore
uses the old word, and every tone whose first beat is accepted two or more
cycles after that access phase uses the new one. The outcome is free for a
tone accepted earlier that is not yet in flight, for a tone accepted in the
cycle after the access phase, and for a tone that enters flight while the
write waits for a commit or for the zero fill.

10 Requests That Meet
=====================

The outcome of every case in which two requests meet on one register, RAM
word or resource is given in the table below.

.. table:: Meeting requests

   =============================================================  =================================================
   Case                                                           Outcome
   =============================================================  =================================================
   Event raised in the cycle its status bit is cleared            The bit stays set
   Counter increment in the cycle of COUNTER_CLEAR                The counter reads 0
   LINE_CMD access phase in a boundary cycle or the cycle before  The command acts at the following boundary
   SYNC_PERIOD access phase in the acceptance cycle of a beat     The symbol of a first beat takes the old period
   Two state or two mask commands for one line before a boundary  The second is refused with CMD_ERROR
   MASK and a state command for one line before a boundary        Both act at the boundary
   Collapse of a line in the cycle after a LINE_CMD access phase  The command is checked against FROZEN
   TONE_SCALE access phase in the boundary that activates a line  The write is accepted
   Host write and canceller read of one coefficient word          The host write waits until the tone leaves flight
   Host write to a tone read but not committed by the pass        The host write waits for the commit
   Commit pending and first beat of the same tone                 The beat waits at the port until the commit ends
   Commit requested for an accepted first beat not yet checked    The beat passes, the commit waits for the tone
   Error buffer write and host tap write in one cycle             The error write goes first
   Pass read request and host read on one port in a cycle         The pass read goes first, the host read waits
   HOST_CMD while an access is busy                               Refused with PSLVERR
   HOST_CMD in the cycle the previous access completes            Refused with PSLVERR, the access is still busy
   TONE_COUNT written while a zero fill runs                      Refused with PSLVERR
   TONE_COUNT access phase in the cycle before a boundary         The boundary applies the old count, a write above it fills
   Zero fill and update pass on one tone                          The fill waits for the commit, the tone ends at 0
   First sync beat accepted by a pass's last commit write         SYNC_OVERRUN, errors not stored, no pass
   First beat accepted in a completing pass's last commit write   The batch is still JOINING for that symbol
   Fold set not empty at a fold boundary while a pass runs        The fold starts at a later fold boundary
   Fold boundary right behind a sync symbol whose pass starts     That pass runs, the fold starts later
   Fold boundary right behind a sync symbol that starts no pass   The fold starts at the boundary
   Fold boundary's first beat in a pass's last commit write       The fold starts at a later fold boundary
   Clear-only pass beside a JOINING line left out of the mask     The batch goes on unless it is the 48th pass
   Collapse of a line in the cycle of a fold boundary             The line is not yet in the fold set
   =============================================================  =================================================

11 Tone Count
=============

TONE_COUNT holds the requested tone count, and TONE_COUNT_CUR shows the offered
count, which is the count that the next symbol boundary will apply. Every
boundary applies the count that TONE_COUNT_CUR showed in the cycle before it.
The count in use is the count that the last boundary applied, and it is
MAX_TONES after reset.

A write that is not above the count in use is offered from the cycle after its
access phase. On an idle block, a symbol whose first beat is accepted in that
cycle or later takes the new count, and one whose first beat is accepted in the
access phase takes the old one. This holds for a count that lies above the
offered count as well, because the tones up to the count in use still hold
their coefficients.

A write above the count in use starts a zero fill, with the ZERO_FILL status
bit (STATUS bit 0) set. The block writes zero to words 0 to W - 1 of every tone
from the count in use up to the new count, in the write slots of Section 5.3.
TONE_COUNT_CUR shows the new count from the cycle in which the fill's last
coefficient write is presented at the RAM port, and the status bit clears in
that cycle. Until then, TONE_COUNT_CUR shows the lowest of the count it showed
in the access phase and the counts in use from the next cycle on. No symbol
that starts during the fill therefore uses a tone that the fill writes. The
fill also waits for each tone while it is in flight, and while a pass runs
that has not yet committed it, so every tone of every symbol reads coefficient
words of one epoch.

The count in use that decides the fill and gives its first tone is taken in
the cycle after the access phase, after a boundary in that cycle. A write that
raises the count over a lower count applied by that boundary therefore starts
a fill from the applied count. In that case TONE_COUNT_CUR shows the applied
count from the cycle after the access phase until the fill ends, and the
ZERO_FILL bit is set from the second cycle after the access phase. When the
count TONE_COUNT_CUR showed in the access phase is above that count in use, it
is taken one cycle later instead, after a boundary in the second cycle after
the access phase. A write of the count that TONE_COUNT_CUR shows in its access
phase starts no fill and is offered from the cycle after its access phase. For
any other count, if the boundaries up to the second cycle after the access
phase apply counts at or above the new one, no fill runs, TONE_COUNT_CUR shows
the count in use before the first of them in the cycle after the access phase,
and the new count from the second cycle after it.

A join batch whose passes cover different tone counts, or that runs across a
zero fill, restarts its estimates (Section 8.7).

Software loads the added tones' taps before it raises the count.

12 Reset
========

The block has one clock domain. While ``rst_n`` is low, and for the cycles the
internal reset synchronizer takes after its release, ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``irq`` and every RAM enable are low. The
synchronizer releases at the second rising edge of ``clk`` after ``rst_n``
rises. Reset
returns every line to IDLE, clears the masks, disables the FEQ, clears the
epoch counter, the counters, the statistics and the events, drops any pass,
pending command or host access, and returns every register to its reset value.
Beats inside the block are lost. RAM contents are kept but are not trusted.

13 Timing
=========

The latency of a tone runs from the acceptance of its first ingress beat to the
acceptance of its last egress beat with egress ready. It is at most 96 cycles
when beats 1, 2 and 3 of the tone are accepted at most 34, 49 and 64 cycles
after beat 0, which includes back-to-back beats and full-load pacing of one
beat every 17.5 cycles. The ingress decides from the offered beat itself
whether to accept the beat that follows the last beat of a tone inside a
symbol, so s_axis_tready is low in the first cycle that beat is offered. While
a commit of tone 0 is pending, the same holds for every beat inside a symbol.
So a first beat waits inside the block for a commit only in the cases that
Section 8.5 names, and none behind a tone's last beat waits for the end of a
symbol it cuts short. The canceller needs 4G-1 lane cycles per beat and one
free cycle per tone, so 2,048 tones of 16 lines use 124,928 of the 143,750
cycles of a symbol at 575 MHz. The measured figures are in the README.
