..
   ============================================================================
   pcd_interface.rst : precoder ports, formats, memories and registers
   ============================================================================

###########################################
candlewick-PCD Interface Specification
###########################################

1 Design
========

candlewick-PCD precodes the downstream signal of up to 16 lines on up to 2,048
tones with Tomlinson-Harashima (modulo) nonlinear precoding, so that every
receiver sees its own constellation point free of far-end crosstalk. It sits
between the lines' constellation mappers and their IFFTs. Constellation points
u enter on a 128-bit AXI4-Stream slave in tone-major order, and precoded
samples x leave on a 128-bit AXI4-Stream master. Each tone is precoded with one
coefficient set, loaded by software as one packet on a coefficient stream, and
the set's tag leaves with the tone.

For a tone with precoding order pi, a permutation of the lines, the block
computes

.. code-block:: text

   v_pi(k) = M_pi(k)( u_pi(k) - sum over m < k of B_km v_pi(m) )   feedback, k = 0 .. L-1
   x_i     = v_i + sum over j != i of P_ij v_j                      feedforward

B is strictly lower triangular in order positions and P has a unit diagonal in
line coordinates. M_i is the modulo of line i on the tone. The block computes
no coefficients and does not adapt them.

The block has one clock, ``clk``, and one asynchronous active-low reset,
``rst_n``. Both SRAMs sit outside the block. Software controls the block
through an APB4 slave and receives one interrupt. The block shares no state
with the canceller and can be used without it.

1.1 Build Parameters
--------------------

The build parameters are package macros, set on the compiler command line.

.. table:: Build parameters

   ========================  =========  ======================================
   Macro                     Default    Meaning
   ========================  =========  ======================================
   CWK_PCD_NUM_LINES         16         Lines L (16, 8, 4 or 2)
   CWK_PCD_MAX_TONES         2048       Largest tone count (power of two, 4 or more)
   ========================  =========  ======================================

A tone takes G = ceil(L/4) beats. With fewer than four lines a tone still takes
one beat.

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
   s_axis_tvalid        in     1     Data stream valid
   s_axis_tready        out    1     Data stream ready
   s_axis_tdata         in     128   Data beat, four constellation points
   s_axis_tuser         in     62    Data sideband (Section 3.2)
   s_axis_tlast         in     1     Last beat of the symbol
   m_axis_tvalid        out    1     Output valid
   m_axis_tready        in     1     Output ready
   m_axis_tdata         out    128   Output beat, four precoded samples
   m_axis_tuser         out    55    Output sideband (Section 3.2)
   m_axis_tlast         out    1     Copy of the beat's input TLAST
   s_coef_tvalid        in     1     Coefficient stream valid
   s_coef_tready        out    1     Coefficient stream ready
   s_coef_tdata         in     128   Coefficient packet beat (Section 5.3)
   s_coef_tlast         in     1     Last beat of the packet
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
   fb_ram_rd_en         out    1     Feedback RAM read enable
   fb_ram_rd_addr       out    17    Feedback RAM read address
   fb_ram_rd_data       in     128   Feedback RAM read data, two cycles after the address
   fb_ram_wr_en         out    1     Feedback RAM write enable
   fb_ram_wr_addr       out    17    Feedback RAM write address
   fb_ram_wr_data       out    128   Feedback RAM write data
   ff_ram_rd_en         out    1     Feedforward RAM read enable
   ff_ram_rd_addr       out    17    Feedforward RAM read address
   ff_ram_rd_data       in     128   Feedforward RAM read data, two cycles after the address
   ff_ram_wr_en         out    1     Feedforward RAM write enable
   ff_ram_wr_addr       out    17    Feedforward RAM write address
   ff_ram_wr_data       out    128   Feedforward RAM write data
   ===================  =====  ====  ============================================

The feedback RAM address is ``ceil(log2(MAX_TONES x SB))`` bits wide and the
feedforward RAM address ``log2(MAX_TONES) + log2(SP)`` bits, where SB and SP
are the strides of Section 5.

3 Data Stream
=============

3.1 Points and Beats
--------------------

A point or sample is complex with 16-bit two's complement parts, the real part
in bits [15:0] and the imaginary part in bits [31:16]. A beat carries four
samples, line 4b+k of line group b in bits [32k+31:32k]. A symbol of N tones is
sent tone by tone, and within a tone group by group, so it takes G x N beats.
TLAST is set on the last beat of tone N-1 and on no other beat.

3.2 Sideband
------------

The input TUSER fields are listed in the table below. The output TUSER repeats
the input fields of the same beat in bits [45:0] and adds two fields. The
modulo codes do not leave the block.

.. table:: TUSER fields

   ===========  ========  =============================================================
   Field        Bits      Meaning
   ===========  ========  =============================================================
   symbol       [15:0]    Symbol index, constant within a symbol
   sync         [16]      Sync symbol, constant within a symbol
   line_valid   [32:17]   Line-valid mask, bit i for line i, constant within a symbol
   tone         [43:33]   Tone index of the beat
   group        [45:44]   Line group of the beat
   codes        [61:46]   Input only. Modulo code of sample k in [49+4k:46+4k]
   bypass       [46]      Output only. The beat left unprecoded (Section 7)
   tag          [54:47]   Output only. Tag of the coefficient set the tone used
   ===========  ========  =============================================================

Every accepted input beat leaves as exactly one output beat, in order, with the
same symbol, sync, line_valid, tone and group fields and TLAST. A beat that
leaves with the bypass flag carries tag 0.

4 Arithmetic
============

4.1 Rounding, Saturation and Wrap
---------------------------------

``round(v, n)`` divides the integer v by 2^n and rounds to the nearest integer,
with ties going to the even integer. ``sat(v, w)`` clamps v to the range of a
w-bit two's complement number. ``wrap(v, w)`` takes the w low bits of v as a
two's complement number, which is v reduced modulo 2^w into [-2^(w-1),
2^(w-1)). Real and imaginary parts are treated separately everywhere, and every
sum below is exact.

4.2 Modulo Codes
----------------

A constellation point lies on the odd grid of d = 64 LSB, that is every part is
an odd multiple of 64. The modulo code b of a line on a tone is its bit loading
(2 to 15). The real part wraps into [-2^nr d, 2^nr d) with nr = ceil(b/2), the
imaginary part into [-2^ni d, 2^ni d) with ni = floor(b/2). An odd b therefore
uses a rectangular constellation of 2^nr by 2^ni points. Codes 0 and 1 mean no
modulo (linear).

A tone is linear when its symbol is a sync symbol or CTRL.LINEAR is set at the
symbol's first beat. On a linear tone every line is linear, whatever its code.

4.3 Coefficients
----------------

A coefficient is complex with 16-bit parts in units of 2^-(15+s). The scale
s_B applies to the tone's B coefficients and s_P to its P coefficients; both
are 3-bit fields of the tone's header word (Section 5.1). The complex product
is (Cr vr - Ci vi) + j (Cr vi + Ci vr).

4.4 Feedback
------------

The feedback values v are kept with two fraction bits, in units of 1/4 LSB, as
18-bit parts. The rows are taken in order position k = 0 to L-1, and row k
computes line i = pi(k) as given below, where E is the tone's effective set
(Section 6).

.. code-block:: text

   i not in E:   v_i = 4 u_i
   i in E:       S   = sum over m < k with pi(m) in E of B_km v_pi(m)
                 w   = 4 u_i - round(S, 15 + s_B)
                 v_i = sat(w, 18)                      linear tone, or code 0 or 1
                 re(v_i) = wrap(re(w), nr + 9)         otherwise, per part
                 im(v_i) = wrap(im(w), ni + 9)

The wrap of the real part into [-2^(nr+8), 2^(nr+8)) quarter LSB is the modulo
range of Section 4.2, and likewise for the imaginary part.

4.5 Feedforward
---------------

For each line i

.. code-block:: text

   A_i = sum over j != i with i in E and j in E of P_ij v_j
   x_i = sat(round(A_i + v_i x 2^(15 + s_P), 17 + s_P), 16)

So a line that is not effective leaves with x_i = u_i, and it neither
contributes to another line nor receives from one. An output saturation is
counted once for every output sample whose real or imaginary part was clamped.
Output samples of lines at or above L, in the beat of a tone that is
precoded, leave as zero.

5 Memories
==========

Both SRAMs are 128-bit 1R1W memories outside the block. Read data appears on
``*_rd_data`` in the second cycle after the cycle in which ``*_rd_en`` and
``*_rd_addr`` are presented. A read of an address written in the same cycle
returns the old data. There is no write mask. The block drives both address
buses and enables from registers. RAM contents are kept across a reset, but
the identity fill after reset (Section 9) rewrites every used word.

5.1 Feedback RAM
----------------

Tone t takes the words t x SB to t x SB + WB - 1, where WB = 1 + sum over k = 1
to L-1 of ceil(k/4) (37 for 16 lines, 11 for 8, 4 for 4 and 2 for 2) and the
stride SB is WB rounded up to a multiple of 8 (40, 16, 8 and 8). Word 0 of a
tone is its header word. Words WB to SB-1 are never accessed.

.. table:: Header word

   ========  =========  ==========================================================
   Bits      Field      Meaning
   ========  =========  ==========================================================
   [63:0]    order      Line pi(k) of order position k in bits [4k+3:4k]
   [71:64]   tag        Tag of the set, leaves on output TUSER
   [74:72]   scale_b    s_B
   [78:76]   scale_p    s_P
   [95:80]   tone       Tone of the set, as received in the packet
   others    reserved   Stored as received, ignored
   ========  =========  ==========================================================

The B coefficients follow row by row from word 1, rows 1 to L-1, and a row
never shares a word with another. Row k takes ceil(k/4) words starting at word
1 + sum over r = 1 to k-1 of ceil(r/4). Lane l of word j of row k, bits
[32l+31:32l], holds B_k,m with m = 4j + l. Lane slots with m >= k are ignored.
Order positions at or above L are ignored.

5.2 Feedforward RAM
-------------------

A tone takes WP = G x (4G - 1) words (60 for 16 lines) at stride
SP = 2^ceil(log2 WP) (64 for 16 lines). Word w of tone t is at t x SP + w, and
the words w >= WP of a tone are never accessed. Lane k's coefficient sits in
bits [32k+31:32k] of a word, real part in the low half.

Word w = b x (4G-1) + c holds the coefficients that the lanes apply in cycle c
of input group b. For lane k let d = 4b + k, p = c if c < d and p = c + 1
otherwise. Then lane k's coefficient is P_ij with

.. code-block:: text

   i = 4 x floor(p / 4) + k         output line
   j = 4 x b + (p mod 4)            input line

For 16 lines, word 0 of a tone holds P_0,1, P_1,0, P_2,0 and P_3,0 in lanes 0 to
3. A lane slot whose output line i is at or above L is ignored.

5.3 Coefficient Packets
-----------------------

Software sends one coefficient set as one packet on the coefficient stream:
the header word as beat 0, then the WB - 1 B words in feedback RAM order, then
the WP P words in feedforward RAM order, with TLAST on beat WB + WP - 1 (beat
96 for 16 lines). The header beat's tone field names the tone.

The block checks a packet as it arrives. It drops the whole packet when any of
these holds:

- TLAST is set before beat WB + WP - 1;
- TLAST is not set on beat WB + WP - 1, in which case every beat up to and
  including the next TLAST belongs to the dropped packet;
- the tone field is MAX_TONES or more;
- order positions 0 to L-1 do not hold every line 0 to L-1 exactly once.

A dropped packet is counted in DROP_COUNT, raises PACKET_DROP and changes no
RAM word. A packet that passes is counted in PACKET_COUNT and committed.

5.4 Staging and Commit
----------------------

An accepted packet waits in a staging buffer of two packets, so one packet can
arrive while the other waits for or is in its commit. ``s_coef_tready`` is low
while both buffers are taken. Packets commit in arrival order, so of two sets
for one tone the later stays.

The commit of tone t writes its header and B words on the feedback RAM's write
port and its P words on the feedforward RAM's write port, in parallel, in
max(WB, WP) cycles (60 for 16 lines). A tone is in flight from the cycle its first beat is
admitted until the cycle the feedforward issues its last read, or until it is
aborted (Section 7). A commit of tone t starts only in a cycle in which tone t
is not in flight. A packet is pending from the cycle after its last beat is
accepted until its commit ends. While a packet for tone t is pending, the first
beat of tone t is not admitted, and is accepted only into the holding entry. A
later packet waits behind a pending one, so a tone in flight can delay the
commits of other tones.

Every tone of every symbol is therefore computed with one whole coefficient
set, the one last committed before the tone was admitted, and the words of
that set are not written while the tone is in flight. The first read of a
tone's words is the read of its header word, so a tone uses the set that the
feedback RAM holds when that read is issued.

6 Lines
=======

A line is effective for a symbol when its LINE_ENABLE bit is set at the
symbol's first beat and it is set in the symbol's line_valid mask. Lines at or
above L are never effective. Each tone keeps the effective set and the linear
flag of its own symbol through the whole block, so tones of two symbols in the
pipeline at once never mix them. LINE_EFFECTIVE shows the effective set of the
current symbol.

7 Framing Errors and Bypass
===========================

The ingress checks every beat against the symbol's expected sequence. A beat is
in error when any of these holds:

- its tone or group differs from the expected next tone and group;
- TLAST is set on a beat other than group G-1 of tone N-1, or is missing there;
- its symbol index, sync flag or line-valid mask differs from the symbol's
  first beat.

Tones complete before the first error are precoded normally. The tone in
progress at the first error, if any, is aborted: its beats already accepted
leave with their input data unchanged and the bypass flag set, in order, ahead
of the later beats. From the first error to the end of the symbol every beat
leaves with its input data unchanged and the bypass flag set. The symbol is
counted once as malformed and raises MALFORMED.

A symbol ends at a beat with TLAST, or just before a beat of tone 0 and group 0
whose symbol index differs from the current symbol's, which then starts the
next symbol. A symbol whose first beat is not tone 0, group 0 is malformed from
its first beat. So a missing beat, an extra beat, an early or missing TLAST, a
wrong tone or group, or a changed mask, sync flag or index never misaligns later
symbols. Symbol indices need not be consecutive. The tone count N, CTRL.LINEAR
and LINE_ENABLE are sampled at each symbol's first beat and hold for the
symbol.

8 Flow Control and Latency
==========================

The first beat of a tone is admitted only when the block can take the whole
tone: a feedback context, a v buffer and an egress credit are free, at most
one tone waits for the feedforward, no packet for the tone is pending, and the
identity fill has ended. A tone's first beat is admitted in the cycle it is
accepted, with one exception: a beat of tone 0, group 0 with a new symbol index
that arrives before the current symbol has ended is accepted into a one-beat
holding entry, and is admitted from there once the open tone has been
aborted and the conditions above hold. No other beat is accepted while the
entry is taken. Other beats are accepted when the egress order FIFO has room,
at up to one beat a cycle. Output beats wait for ``m_axis_tready`` without
limit, and the block stops accepting input when its buffers fill.

The latency of a tone runs from the acceptance of its first input beat to the
acceptance of its last output beat with ``m_axis_tready`` high. It is at most
320 cycles when beats 1, 2 and 3 of the tone are accepted at most 17, 35 and 52
cycles after beat 0, which includes back-to-back beats and full-load pacing of
one beat every 17.5 cycles. The feedforward lanes need 4G - 1 lane cycles per
input group and one free read slot per tone, so 2,048 tones of 16 lines use
124,928 of the 143,750 cycles of a symbol at 575 MHz.

9 Reset
=======

The block has one clock domain. While ``rst_n`` is low, and until the internal
reset synchronizer releases two cycles after it rises, ``s_axis_tready``,
``s_coef_tready``, ``m_axis_tvalid``, ``pready``, ``irq`` and every RAM enable
are low. After that the APB slave works at once, and the block writes the
identity set (order 0 to 15, zero B and P, tag 0, zero scales, the tone's number
in the tone field) to every tone of both RAMs, which takes MAX_TONES x max(WB, WP)
cycles (122,880 for the default build). Both stream slaves stay not ready until
the fill ends, which raises FILL_DONE. The fill ends in the cycle of its last
RAM write, in which ``s_coef_tready`` can rise.

Reset drops any staged packet, any beat and tone inside the block and any host
access, clears the counters and events, and returns every register to its
reset value.

10 Registers
============

10.1 Access
-----------

The APB4 slave answers every access in the first cycle of its access phase
with PREADY high. A read returns the register's value in the setup phase. A
write takes effect at the end of its access phase.

Registers are decoded on PADDR[11:2], and an address with PADDR[1:0] not zero
is unmapped. PSLVERR is raised for unmapped addresses, writes to read-only
registers and refused writes. A refused write changes nothing. Writes honour
PSTRB byte by byte, and the checks apply to the value after the enabled bytes
are merged. HOST_CMD refuses a write with any strobe low. A write to
EVENT_STATUS or COUNTER_CLEAR acts only on the bits of enabled bytes. Reserved
bits read as 0 and ignore writes. Reads of write-only registers return 0.
PPROT is ignored.

10.2 Register Map
-----------------

The registers are listed in the table below. Access RW is read-write, RO
read-only, WO write-only and W1C write-one-to-clear.

.. table:: Register map

   =======  ================  ======  ==============  ==========================================
   Offset   Name              Access  Reset           Function
   =======  ================  ======  ==============  ==========================================
   0x000    ID                RO      0x5043_4431     Block identifier
   0x004    BUILD             RO      build           [4:0] L, [20:8] MAX_TONES
   0x008    CTRL              RW      0               Bit 0 LINEAR, every line linear
   0x00C    COUNTER_CLEAR     WO      0               Bit 0 clears the counters
   0x010    TONE_COUNT        RW      MAX_TONES       [11:0] tone count N, 1 to MAX_TONES
   0x014    STATUS            RO      0               Bit 0 fill busy, [2:1] staged packets, 3 commit pending, 4 host busy
   0x018    TONE_COUNT_CUR    RO      MAX_TONES       [11:0] tone count of the current symbol
   0x01C    LINE_ENABLE       RW      0               Bit i enables line i
   0x020    LINE_EFFECTIVE    RO      0               Effective set of the current symbol
   0x040    EVENT_STATUS      W1C     0               Event bits (Section 10.3)
   0x044    EVENT_ENABLE      RW      0               Event enables, same bits
   0x060    HOST_ADDR         RW      0               [16:0] word address, bit 31 RAM (1 feedforward)
   0x064    HOST_CMD          WO      0               Any write starts a read
   0x068    HOST_STATUS       RO      0               Bit 0 busy, bit 1 done
   0x080    HOST_RDATA0-3     RO      0               Read word bits [31:0] to [127:96]
   0x0A0    SYMBOL_COUNT      RO      0               Symbols started
   0x0A4    MALFORMED_COUNT   RO      0               Malformed symbols
   0x0A8    PACKET_COUNT      RO      0               Packets accepted
   0x0AC    DROP_COUNT        RO      0               Packets dropped
   0x0B0    COMMIT_COUNT      RO      0               Commits ended
   0x0B4    SAT_COUNT         RO      0               Saturated output samples
   0x0B8    FF_BUSY_COUNT     RO      0               Cycles in which the feedforward lanes apply a word
   0x0BC    FB_BUSY_COUNT     RO      0               Cycles in which the feedback lanes take a word
   0x0C0    CYCLE_COUNT       RO      0               Cycles since reset or clear
   =======  ================  ======  ==============  ==========================================

TONE_COUNT refuses 0 and values above MAX_TONES. LINE_ENABLE bits at or above L
are reserved. The counters are 32 bits wide, wrap, and are cleared by reset and
by COUNTER_CLEAR. A clear in the same cycle as an increment wins. SAT_COUNT
adds the number of output samples saturated in a cycle.

10.3 Events and Interrupt
-------------------------

An event sets its EVENT_STATUS bit. A write of 1 clears the bit, and an event
in the same cycle as the clear leaves the bit set. ``irq`` is the OR of
EVENT_STATUS AND EVENT_ENABLE, registered, so it follows both registers by one
cycle.

.. table:: Events

   =====  ===============  ==========================================================
   Bit    Name             Raised when
   =====  ===============  ==========================================================
   0      MALFORMED        a symbol is found malformed
   1      PACKET_DROP      a coefficient packet is dropped
   2      OUTPUT_SAT       an output sample saturated
   3      FILL_DONE        the identity fill after reset has ended
   4      HOST_DONE        a host RAM read has completed
   =====  ===============  ==========================================================

10.4 Host RAM Read
------------------

Software writes HOST_ADDR, then HOST_CMD. HOST_STATUS shows busy until the read
completes, then done, which stays set until the next HOST_CMD. The word is then
in HOST_RDATA0 to HOST_RDATA3. Completion raises HOST_DONE. HOST_CMD is refused
while a read is busy and for an address at or above MAX_TONES x SB words of the
feedback RAM or MAX_TONES x SP words of the feedforward RAM. The read uses a
cycle in which the datapath does not read that RAM. A read completes in the
cycle after its data returns. A read of a word that a commit writes at about
the same time returns the old or the new word; the order is free.

11 Requests That Meet
=====================

The outcome of every case in which two requests meet on one register, RAM
word or resource is given in the table below.

.. table:: Meeting requests

   ===============================================================  =================================================
   Case                                                             Outcome
   ===============================================================  =================================================
   Event raised in the cycle its status bit is cleared              The bit stays set
   Counter increment in the cycle of COUNTER_CLEAR                  The counter reads 0
   Packet pending and first beat of the same tone                   The beat is held until the commit ends
   Last packet beat and first beat of its tone in the same cycle    The beat passes, the commit waits for the tone
   Packet for a tone in flight                                      The commit waits until the tone leaves flight
   Two packets for one tone                                         Both commit in arrival order, the later stays
   Packet beat offered during the identity fill                     Not accepted until the fill ends
   Host read of a word that a commit writes                         Old or new word, the order is free
   HOST_CMD while a read is busy                                    Refused with PSLVERR
   LINE_ENABLE, CTRL or TONE_COUNT write and a symbol's first beat  A write whose access phase ends in the cycle the beat is accepted acts from the next symbol
   Framing error and a new symbol's first beat                      The tone in progress is aborted, the new symbol starts
   ===============================================================  =================================================
