=========================================
bedrock-ppi parallel peripheral interface
=========================================

``bedrock_ppi`` is a three-mode parallel peripheral interface in the manner of the KR580VV55
(the Soviet counterpart of the 8255): three 8-bit ports A, B and C, simple I/O (mode 0),
strobed I/O with handshakes on port C (mode 1) and a bidirectional strobed port A (mode 2),
all set by one control word. The original's asynchronous RD/WR bus is replaced by an APB4
completer; the original's A1:A0 map becomes four word addresses. The peripheral side (port
pins, STB, ACK) is asynchronous to the block's clock and synchronized.

References, cited by title and section:

* [VV55] *KR580VV55 operation description* (Ukrainian text): sections on programming the
  mode (the control word), mode 0, mode 1, mode 2 and port C bit set/reset.

Behaviour this block keeps from the original: the control word format, the 16 mode 0
direction combinations, the port C bit assignment of every handshake, the status bits read
from port C, the INTE flip-flops behind port C bit set/reset, and a mode set clearing every
output latch and status flip-flop. What it adds: synchronization in clk_i periods, a STATUS
register with an overrun bit per port, ``irq_o``, and ``pslverr_o`` on refused transfers.

.. contents::
   :depth: 2

1. Block diagram
================

::

                              clk_i domain
   reset_i --> [reset sync] --> rst_n (every flop below)

   pa_i[7:0] --> [sync]x8 --+---------------------------------> read mux (mode 0 input)
                            +--> strobed input A: latch, IBF, OVR ---+
   pb_i[7:0] --> [sync]x8 --+---------------------------------> read mux
                            +--> strobed input B: latch, IBF, OVR ---+
   pc_i[7:0] --> [sync]x8 --+-- PC4 STBA, PC2 STBB, PC6 ACKA, PC2 ACKB (edge detect)
                            +--> strobed output A, B: OBF ------------+
                            +--> read mux (port C free inputs)        |
                                                                      v
   APB4 <--> register unit: decode, checks,     port A, B: output latch, drive --> pa_o, pa_oe_o,
             CONTROL, read mux, strobes  ---->                                      pb_o, pb_oe_o
                                                port C: latch, INTE, INTR, pins -> pc_o, pc_oe_o
                                                                                 -> irq_o

Every input but ``clk_i`` is asynchronous and enters a ``bedrock_sync_bit`` of
``SYNC_STAGES`` flops (24 pin synchronizers, STB and ACK among them as port C pins). Port
data are never used straight from the synchronizers in a strobed mode: they are loaded only
at the synchronized STB fall, under the rule of section 7. Every output is a flop.

2. Clocks, reset and parameters
===============================

=========  ==============  ====================================================
clock      target (ASAP7)  holds
=========  ==============  ====================================================
clk_i      300 MHz         everything
=========  ==============  ====================================================

``reset_i`` is active high and asynchronous; ``bedrock_reset_sync`` makes the internal
active-low reset: asserted at once, released after ``SYNC_STAGES`` clk_i edges. Every flop
is reset.

============  =======  =======================  ===========================================
parameter     default  legal (checked at elab)  meaning
============  =======  =======================  ===========================================
SYNC_STAGES   2        2..4                     flops in every synchronizer and in the
                                                reset synchronizer; called S below
============  =======  =======================  ===========================================

T is the clk_i period. Reset state:

====================  ===================================================================
item                  after reset
====================  ===================================================================
CONTROL               9BH: both groups mode 0, ports A, B and both C halves inputs
every pad             released: ``pa_oe_o``, ``pb_oe_o``, ``pc_oe_o`` all 0; ``pa_o``,
                      ``pb_o``, ``pc_o`` all 0
latches, flags        output latches A, B, C, input latches A, B, IBF, OBF, INTE, INTR,
                      OVR: all 0
``irq_o``             0
APB outputs           ``pready_o``, ``pslverr_o``, ``prdata_o`` 0
pin synchronizers     every stage 1 (the idle level of STB and ACK)
====================  ===================================================================

3. Pins
=======

Module ``bedrock_ppi``.

==============  ===  =====  =======  ===========================================================
pin             dir  width  domain   meaning
==============  ===  =====  =======  ===========================================================
clk_i           in   1      \-       block clock
reset_i         in   1      async    reset, active high
psel_i          in   1      clk_i    APB4 select
penable_i       in   1      clk_i    APB4 enable (access phase)
pwrite_i        in   1      clk_i    1 = write
paddr_i         in   12     clk_i    byte address; registers are words at multiples of 4
pwdata_i        in   32     clk_i    write data
pstrb_i         in   4      clk_i    write strobes; a write needs all four set
pprot_i         in   3      clk_i    ignored
prdata_o        out  32     clk_i    read data, valid while ``pready_o`` is high, else 0
pready_o        out  1      clk_i    high in the first access-phase clock (no wait states)
pslverr_o       out  1      clk_i    high with ``pready_o`` when the transfer is refused
pa_o            out  8      clk_i    port A output latch
pa_oe_o         out  8      clk_i    port A drive enable per bit (all eight equal)
pa_i            in   8      async    port A pin levels
pb_o            out  8      clk_i    port B output latch
pb_oe_o         out  8      clk_i    port B drive enable per bit (all eight equal)
pb_i            in   8      async    port B pin levels
pc_o            out  8      clk_i    port C pin values: free outputs' latch bits, handshake
                                     outputs (INTR, IBF, OBF_N); 0 where not driven
pc_oe_o         out  8      clk_i    port C drive enable per bit
pc_i            in   8      async    port C pin levels; STB and ACK arrive here
irq_o           out  1      clk_i    interrupt, level: INTRA or INTRB (section 10)
==============  ===  =====  =======  ===========================================================

Each pad is a value, a drive enable and an input level per bit. ``pa_o`` and
``pb_o`` always show the output latch; the drive enable decides whether the pad drives it.
OBF_N is the active-low output-buffer-full pin of the original (low = a byte waits for the
peripheral); the internal flag OBF is its inverse.

4. Registers
============

APB4 completer, 32-bit, registers at the byte offsets below, ``paddr_i[1:0] = 0``. The
first four are the original's A1:A0 map. Bits 31:8 (31:2 for STATUS) read 0.

=======  ========  ===========  =================================================  ==========
offset   register  access       fields                                             reset
=======  ========  ===========  =================================================  ==========
00H      PORT_A    RW           [7:0] port A (section 6 for read and write)        latch 00
04H      PORT_B    RW           [7:0] port B                                       latch 00
08H      PORT_C    RW           [7:0] port C (per bit, section 6)                  latch 00
0CH      CONTROL   RW           [7:0] control word (section 5); reads the last     0000009B
                                mode-set word
10H      STATUS    RO, W1C      [0] OVR_A, [1] OVR_B: a strobe overwrote an        00000000
                                unread input byte (section 8)
=======  ========  ===========  =================================================  ==========

Every other offset, and every offset with ``paddr_i[1:0] != 0``, is unmapped.

Write checks (a failed check refuses the write: ``pslverr_o``, nothing changes):

==============  ===============================================================
register        accepted writes
==============  ===============================================================
any write       ``pstrb_i = 1111``; ``pwdata_i[31:8] = 0`` (``[31:2]`` for STATUS)
PORT_A          only while port A has an output: mode 0 output, mode 1 output or
                mode 2; refused in mode 0 input and mode 1 input
PORT_B          only while port B is an output (mode 0 or mode 1 output)
PORT_C          always; only the free output bits take the value (section 6)
CONTROL         always (bits 6:4 of a bit set/reset word are ignored, as on the
                original)
STATUS          always: a 1 clears its bit, a 0 leaves it
==============  ===============================================================

Reads of a mapped register are never refused.

APB timing
----------

The block decodes the address, checks a write, forms the read data and registers
``pready_o``, ``pslverr_o`` and ``prdata_o`` at the *setup edge* (``psel_i = 1``,
``penable_i = 0``), so the access phase completes in its first clock. A read takes its data
as the registers and synchronizers stood before the setup edge, and its side effect (IBF
clear, section 8) happens at the setup edge too. A write is applied at the *access edge* (the
next edge: ``psel_i``, ``penable_i`` and ``pready_o`` high). Outside an access phase
``pready_o``, ``pslverr_o`` and ``prdata_o`` are 0. The master follows each setup phase with
an access phase and holds ``paddr_i``, ``pwrite_i``, ``pwdata_i`` and ``pstrb_i`` stable
through it (APB4); a transfer takes two clocks, so at most one setup edge or one access edge
falls on any clk_i edge. An access phase whose setup edge the block did not take (its reset
was released between the two phases, or at the access phase's first edge) gets
``pready_o`` with ``pslverr_o`` high and ``prdata_o`` 0 from the first edge the block takes
out of reset in that access phase, and changes nothing: the access phase then lasts two
clocks (reset released between the phases) or three (released at its first edge), and no
requester waits for ``pready_o`` forever.

::

   clk_i edge     s-1     s       s+1     s+2
   psel_i         _______/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\________
   penable_i      _______________/‾‾‾‾‾‾‾\________
   pready_o       ________/‾‾‾‾‾‾‾\_______________
   pslverr_o      ________/‾‾‾‾‾‾‾\_______________ (refused transfers only)
   prdata_o               X data  X 0
   read                   ^ data taken, IBF cleared (setup edge s)
   write                          ^ applied (access edge s+1)

5. Control word
===============

A write to CONTROL with bit 7 = 1 is a *mode set*; with bit 7 = 0 it is a *bit set/reset*
of port C ([VV55], programming the mode; port C bit set/reset).

Mode set (bit 7 = 1)
--------------------

=====  ========================  ===============================================================
bit    name                      meaning
=====  ========================  ===============================================================
7      mode set flag             1
6:5    group A mode              00 mode 0, 01 mode 1, 1x mode 2 (bit 5 ignored when bit 6 is 1)
4      port A direction          1 input, 0 output (mode 0 and 1; ignored in mode 2)
3      port C upper direction    1 input, 0 output: PC7..PC4 bits free in the group A mode
2      group B mode              0 mode 0, 1 mode 1
1      port B direction          1 input, 0 output
0      port C lower direction    1 input, 0 output: PC3..PC0 bits free in the modes of both
                                 groups (PC3 only while group A is in mode 0)
=====  ========================  ===============================================================

A mode set takes effect at its access edge: the new directions and port C assignments drive
the pads from that edge, and everything listed below is cleared at that edge, even when the
word repeats the current mode.

=======================================  ==================================================
cleared by every mode set                state after the mode-set edge
=======================================  ==================================================
output latches A, B, C                   0 (an output port drives 00)
input latches A, B                       0
IBF A, IBF B                             0 (IBF pins low where assigned)
OBF A, OBF B                             0 (OBF_N pins high where assigned)
INTE A_IN, INTE A_OUT, INTE B            0
INTRA, INTRB, ``irq_o``                  0
OVR_A, OVR_B                             0
handshake states                         idle (section 8); a strobe edge taken at the same
                                         edge is discarded
=======================================  ==================================================

Not cleared: the synchronizers and edge detectors, which follow the pins in every mode. A
pin change taken after the mode-set edge belongs to the new mode.

CONTROL reads back the last mode-set word, all eight bits as written (so C0H and E0H both
read as written and both mean mode 2). A bit set/reset does not change it. After reset it
reads 0000009BH.

Port C bit set/reset (bit 7 = 0)
--------------------------------

=====  =============  ================================================
bit    name           meaning
=====  =============  ================================================
7      flag           0
6:4    \-             ignored
3:1    bit select     port C bit 0..7
0      value          1 set, 0 reset
=====  =============  ================================================

What it does depends on the role of the selected bit in the current mode (section 6):

+----------------------------+-----------------------------------------------------+
| role of the bit            | effect of bit set/reset                             |
+============================+=====================================================+
| free output                | the latch bit takes the value (the pad follows)     |
+----------------------------+-----------------------------------------------------+
| free input                 | none                                                |
+----------------------------+-----------------------------------------------------+
| handshake input (STB, ACK) | the INTE flip-flop at that position takes the value |
+----------------------------+-----------------------------------------------------+
| handshake output (INTR,    | none (the pin shows the handshake)                  |
| IBF, OBF_N)                |                                                     |
+----------------------------+-----------------------------------------------------+

6. Modes, port C assignment and port access
===========================================

Each bit of port C has one role in each mode: free (input or output by bit 3 or bit 0 of
the control word), handshake input (STB or ACK, never driven), or handshake output (INTR,
IBF or OBF_N, always driven).

Group A: port A and PC7..PC3
----------------------------

PC3 belongs to group A only in modes 1 and 2; in mode 0 it is a free bit of the lower half.

==================  ==========  ==========  ==========  ==========  ==========
group A mode        PC7         PC6         PC5         PC4         PC3
==================  ==========  ==========  ==========  ==========  ==========
0                   free (D3)   free (D3)   free (D3)   free (D3)   free (D0)
1, port A input     free (D3)   free (D3)   IBFA out    STBA in     INTRA out
1, port A output    OBFA_N out  ACKA in     free (D3)   free (D3)   INTRA out
2                   OBFA_N out  ACKA in     IBFA out    STBA in     INTRA out
==================  ==========  ==========  ==========  ==========  ==========

Group B: port B and PC2..PC0
----------------------------

==================  ==========  ==========  ==========
group B mode        PC2         PC1         PC0
==================  ==========  ==========  ==========
0                   free (D0)   free (D0)   free (D0)
1, port B input     STBB in     IBFB out    INTRB out
1, port B output    ACKB in     OBFB_N out  INTRB out
==================  ==========  ==========  ==========

Dn is the control word bit that sets the free bit's direction. In mode 2 group B runs in
mode 0 or mode 1 alongside, as its own bits say.

INTE flip-flops: INTE A_IN sits at PC4 (STBA), INTE A_OUT at PC6 (ACKA), INTE B at PC2 (STBB
or ACKB). In mode 2 INTE A_OUT is the original's INTE1 and INTE A_IN its INTE2. An INTE is
reachable only while its position is a handshake input; otherwise it stays 0.

Pads
----

=========  ====================  ===========================================================
port       mode                  drive
=========  ====================  ===========================================================
A, B       mode 0 or 1, input    released (``oe = 00``)
A, B       mode 0 or 1, output   driven (``oe = FF``) with the output latch
A          mode 2                driven with the output latch while ACKA is seen low
                                 (section 9), released otherwise
C bit      free input            released; ``pc_o`` bit 0
C bit      free output           driven with its latch bit
C bit      handshake input       released; ``pc_o`` bit 0
C bit      handshake output      driven with INTR, IBF or OBF_N as it stands after each edge
=========  ====================  ===========================================================

Reads
-----

A read returns the state before its setup edge; "seen" pin levels are those of the
synchronizer outputs then (section 7).

=========  ==================  ======================================  ========================
register   mode                read returns                            side effect (setup edge)
=========  ==================  ======================================  ========================
PORT_A     mode 0 input        pins A as seen (not latched)            none
PORT_A     mode 0 output       output latch A                          none
PORT_A     mode 1 input        input latch A                           IBF A cleared
PORT_A     mode 1 output       output latch A                          none
PORT_A     mode 2              input latch A                           IBF A cleared
PORT_B     mode 0 input        pins B as seen                          none
PORT_B     mode 0 output       output latch B                          none
PORT_B     mode 1 input        input latch B                           IBF B cleared
PORT_B     mode 1 output       output latch B                          none
PORT_C     any                 per bit, table below                    none
CONTROL    any                 last mode-set word                      none
STATUS     any                 OVR_B, OVR_A                            none
=========  ==================  ======================================  ========================

An IBF clear at a setup edge that is also the take edge of a new strobe is cancelled
(section 8). Port C, per bit:

======================  ====================================================================
role of the bit         a read returns
======================  ====================================================================
free input              the pin as seen
free output             the latch bit
INTRA, INTRB            the INTR flag (as on the pin)
IBFA, IBFB              the IBF flag (as on the pin)
OBFA_N, OBFB_N          the OBF_N pin level: 0 while a byte waits, 1 when empty
STBA, ACKA, STBB, ACKB  the INTE flip-flop at that position (not the pin)
======================  ====================================================================

So in mode 1 input on both groups port C reads {PC7, PC6, IBFA, INTE A_IN, INTRA, INTE B,
IBFB, INTRB}, and in mode 2 with group B in mode 1 output {OBFA_N, INTE A_OUT, IBFA,
INTE A_IN, INTRA, INTE B, OBFB_N, INTRB}: the original's status words.

Writes
------

=========  ==================  =================================================================
register   mode                write does (access edge)
=========  ==================  =================================================================
PORT_A     mode 0 output       output latch A takes the byte
PORT_A     mode 1 output       output latch A takes the byte; OBF A set (OBFA_N low), so INTRA
                               falls (section 10)
PORT_A     mode 2              as mode 1 output; the byte is driven only while ACKA is seen low
PORT_A     input modes         refused (``pslverr_o``)
PORT_B     mode 0 output       output latch B takes the byte
PORT_B     mode 1 output       output latch B takes the byte; OBF B set (OBFB_N low), INTRB
                               falls
PORT_B     input modes         refused
PORT_C     any                 each free output bit takes the byte's bit; every other bit
                               (free input, handshake) ignores it; accepted
=========  ==================  =================================================================

7. Pin timing
=============

Edges and names
---------------

Edges are clk_i rising edges. "At edge e" means the flops take new values at e; "before e"
means the values in the period before e. Every output changes just after an edge.

A change of a pin is taken by the first flop of its synchronizer at the first edge after it,
or one edge later when that flop goes metastable and resolves to the old level. For a pin
change X, P_X is that edge. The synchronizer output shows the new level from edge
P_X + S - 1, and the block acts on it at the *take edge* P_X + S. In simulation, where nothing
goes metastable, P_X is the first edge after the change; a change at the same instant as an
edge is undefined (either edge).

The pin's *seen level* before edge e is the level its first flop took at edge e - S (the
synchronizer output). A fall of STB or ACK is *taken* at edge e when the pin is seen low
before e and was seen high before e - 1; a rise likewise. Falls and rises of a pin are taken
alternately.

Minimum widths
--------------

A level that lasts at least 2 T is seen for sure: one edge inside it takes it cleanly. A
shorter level may be missed (nothing happens) or seen (it acts as a full pulse).

+------------------------------------------+----------------------------------------------------+
| pulse                                    | minimum, clk_i periods                             |
+==========================================+====================================================+
| STB low                                  | 2                                                  |
+------------------------------------------+----------------------------------------------------+
| STB high between two strobes             | 2                                                  |
+------------------------------------------+----------------------------------------------------+
| ACK low (mode 1, and mode 2 for OBF)     | 2                                                  |
+------------------------------------------+----------------------------------------------------+
| ACK high between two acknowledges        | 2                                                  |
+------------------------------------------+----------------------------------------------------+
| ACKA low in mode 2 for the peripheral to | S + 2, plus the pad's clock-to-output time and the |
| take the driven byte before ACKA rises   | peripheral's setup                                 |
+------------------------------------------+----------------------------------------------------+

The widths add no margin for pad and board skew or the flops' own setup and hold times.

Input data setup and hold
-------------------------

At the take edge of STB's fall (P_F + S) the input latch takes the port's pins as their own
synchronizers' first flops took them at P_F, the same edge at which STB's first flop took the
0. The data and STB chains have the same depth, so S cancels: what is left is where P_F falls
— up to one period after STB's fall, and one more when STB's first flop resolves late. Hence,
in clk_i periods:

* **setup 0**: the data are stable when STB falls (they may change together only at the
  risk of the flops' setup time);
* **hold 2**: the data stay stable until 2 T after STB's fall.

With STB low for its minimum 2 T, data held while STB is low meet the rule. A data bit
changing inside the window may be taken old or new, each bit on its own. The pin levels seen
by a mode 0 read are those the first flops took at s - S for a setup edge s.

Mode 2 drive window
-------------------

``pa_oe_o`` rises at the take edge of ACKA's fall and falls at the take edge of its rise:

====================  ==============================================================
event                 from the ACKA pin change, clk_i periods (+1 if its first flop
                      resolves late)
====================  ==============================================================
drive on              more than S, at most S + 1
drive off             more than S, at most S + 1
====================  ==============================================================

So the byte is on port A from at most S + 2 periods after ACKA falls (late flop counted)
until at least S periods after it rises. The peripheral must have released port A within S
periods of its ACKA fall and may drive it again only S + 2 periods after its ACKA rise.

8. Handshakes
=============

Priorities below are per port and per edge, highest first; values are those before the edge
unless marked "new". A read's setup edge and a write's access edge never coincide.

Mode 1 strobed input (and the input half of mode 2)
---------------------------------------------------

Port A uses STBA (PC4), IBFA (PC5), INTE A_IN; port B uses STBB (PC2), IBFB (PC1), INTE B.
Three states; IBF is 1 in STROBED and FULL::

            mode set, reset (from any state)
                  |
                  v
     +------> IDLE (IBF 0) ------------ STB fall taken: latch <- pins ------------+
     |          ^                                                                 v
     |          +-------------------------- read -------------------- STROBED (IBF 1, STB seen low)
     |                                                                  |         ^
     |                                                   STB rise taken |         | STB fall taken:
     |                                                                  v         | latch <- pins,
     +------------------------------------- read ------------------- FULL (IBF 1, | OVR set
                                                                     STB seen ----+
                                                                     high; INTR = INTE)

==========  ===============================================  =====================================
priority    condition at edge e                              effect at e
==========  ===============================================  =====================================
1           mode set (access edge)                           IDLE, latch 0, OVR 0
2           STB fall taken (state IDLE or FULL)              latch <- pins as taken at P_F;
                                                             STROBED; OVR set if the state was
                                                             FULL and e is not the setup edge of
                                                             a read of this port
3           read of this port (setup edge), state STROBED    IDLE
            or FULL
4           STB rise taken, state STROBED                    FULL
==========  ===============================================  =====================================

A read at the take edge of a fall returns the byte before it (the old one) and leaves the new
byte with IBF 1: no byte is lost and OVR is not set, since the old byte was delivered. A read
in STROBED clears IBF while STB is still low; the rise that follows then changes nothing. An
STB rise taken in IDLE or FULL changes nothing. STB edges are acted on only while the mode
assigns the pin as STB (mode set rules above).

Timing, S = 2, INTE A_IN = 1, port A, nothing metastable (the CPU reads at setup edge 9)::

   clk_i edge       0   1   2   3   4   5   6   7   8   9   10  11
   pc_i[4] STBA     ‾‾‾\_______________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   STBA synced      ‾‾‾‾‾‾‾‾\_______________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   pa_i             X byte D        X don't care
   input latch A    X old       X D
   pc_o[5] IBFA     ____________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________
   pc_o[3] INTRA    ____________________________/‾‾‾‾‾‾‾\___________
   psel_i           ___________________________________/‾‾‾‾‾‾‾\____
   penable_i        _______________________________________/‾‾‾\____
   pready_o         ____________________________________/‾‾‾\_______
   prdata_o                                             X D X 0

P_F = 1, take at 3 (IBF, latch D as taken at 1); P_R = 5, take at 7 (INTRA). The read's
setup edge 9 clears IBF, and so INTRA.

Mode 1 strobed output (and the output half of mode 2)
-----------------------------------------------------

Port A uses ACKA (PC6), OBFA_N (PC7), INTE A_OUT; port B uses ACKB (PC2), OBFB_N (PC1),
INTE B. OBF is the internal flag (1 = full); the pin shows OBF_N = not OBF::

            mode set, reset (from any state)
                  |
                  v
     +------> EMPTY (OBF 0, OBF_N high) ------ accepted port write ------> FULL (OBF 1,
     |        INTR = INTE while ACK seen high                              OBF_N low)
     |                                                                     |      ^
     +------------------------------ ACK fall taken -----------------------+      |
                                                                           +------+
                                                        accepted port write (new byte)

==========  ===============================================  =====================================
priority    condition at edge e                              effect at e
==========  ===============================================  =====================================
1           mode set (access edge)                           EMPTY
2           accepted write of this port (access edge)        output latch <- byte; FULL
3           ACK fall taken, state FULL                       EMPTY
==========  ===============================================  =====================================

The write that coincides with the take of an ACK fall wins: the peripheral's ACK was for the
byte before, and the new byte waits with OBF_N low. ACK falls taken in EMPTY change nothing
(but drop INTR while ACK is low, section 10). A write while FULL replaces the waiting byte
without a record. OBF is cleared only by a taken ACK fall, a mode set or reset; it is set only
by an accepted write.

Timing, S = 2, INTE A_OUT = 1, port A, write at setup edge 1 and access edge 2::

   clk_i edge       0   1   2   3   4   5   6   7   8   9   10  11  12
   psel_i           ___/‾‾‾‾‾‾‾\________________________________________
   penable_i        _______/‾‾‾\________________________________________
   pready_o         ____/‾‾‾\___________________________________________
   pa_o             X old   X D
   pc_o[7] OBFA_N   ‾‾‾‾‾‾‾‾\___________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   pc_i[6] ACKA     ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   ACKA synced      ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______________/‾‾‾‾‾‾‾‾‾‾‾
   pc_o[3] INTRA    ‾‾‾‾‾‾‾‾\___________________________________/‾‾‾‾‾‾‾

The byte and OBFA_N change at the same access edge, so the byte is on the pins when OBFA_N
falls. P_F = 5, take at 7 (OBFA_N high); P_R = 9, take at 11 (INTRA).

9. Mode 2
=========

Port A runs the strobed input of section 8 (STBA, IBFA, INTE A_IN) and the strobed output
(ACKA, OBFA_N, INTE A_OUT) at once, with one INTRA (section 10). The two halves share no
state: a write sets OBF, a read clears IBF, and each strobe acts on its own half. Port A's
drive is ACK-gated: ``pa_oe_o`` is FF after edge e when ACKA is seen low before e, 00 when
seen high; ``pa_o`` holds the output latch throughout. A mode set to mode 2 with ACKA already
seen low drives at the mode-set edge (the latch is then 00). ACKA low drives the latch whether
or not OBF is set. The input latch takes ``pa_i`` at a taken STBA fall whatever drives the
pins; the peripheral must not drive port A while ``pa_oe_o`` is 1 (section 7).

::

   OUTPUT HALF    EMPTY --write--> FULL --ACKA fall--> EMPTY      (section 8)
   INPUT HALF     IDLE --STBA fall--> STROBED --STBA rise--> FULL --read--> IDLE
   DRIVE          pa_oe_o = FF while ACKA seen low, else 00

   peripheral:  wait OBFA_N low -> ACKA low -> take byte -> ACKA high -> release
                drive pa_i -> STBA low -> STBA high (data held 2 T after the fall)

Timing, S = 2, INTE A_OUT = 1, INTE A_IN = 0, one output then one input transfer::

   clk_i edge       0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  16  17  18
   pa_o             X old   X D1 (written, access edge 2)
   pc_o[7] OBFA_N   ‾‾‾‾‾‾‾‾\___________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   pc_i[6] ACKA     ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   pa_oe_o          ____________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________________________
   pc_o[3] INTRA    ‾‾‾‾‾‾‾‾\_______________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   pa_i             X released                                              X D2            X rel
   pc_i[4] STBA     ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_______/‾‾‾‾‾‾‾‾
   input latch A    X old                                                               X D2
   pc_o[5] IBFA     ____________________________________________________________________/‾‾‾‾‾‾‾

ACKA: P_F = 5, take at 7 (OBFA_N high, drive on); P_R = 10, take at 12 (drive off, INTRA).
STBA: P_F = 15, take at 17 (IBFA, latch D2).

10. Interrupts
==============

INTRA and INTRB are flags recomputed at every edge from the new values of that edge (so they
change at the same edge as their causes); L_STB and L_ACK are the pin levels seen before the
edge (1 = high):

==================  ===================================================================
group mode          INTR after the edge
==================  ===================================================================
A mode 0            INTRA 0 (PC3 is a free bit)
A mode 1 input      INTRA = INTE A_IN and state FULL (IBF 1 and STBA seen high)
A mode 1 output     INTRA = INTE A_OUT and not OBF A and L_ACKA
A mode 2            INTRA = (INTE A_OUT and not OBF A and L_ACKA) or
                    (INTE A_IN and state FULL)
B mode 0            INTRB 0
B mode 1 input      INTRB = INTE B and state FULL
B mode 1 output     INTRB = INTE B and not OBF B and L_ACKB
==================  ===================================================================

So INTR rises at the take edge of STB's rise with a byte waiting (input) and at the take edge
of ACK's rise with the buffer empty (output); it falls at the read's setup edge (input), at
the write's access edge (output), at a taken STB fall over an unread byte (overrun) or an ACK
fall in EMPTY, and at an INTE reset. Setting INTE while the condition holds raises INTR at
that access edge; in particular INTE A_OUT or INTE B set in an output mode right after a mode
set raises INTR at once (buffer empty, ACK high), the original's way to ask for the first byte.

``irq_o`` = INTRA or INTRB, from a flop loaded with the same new values, so it changes at the
same edge as the INTR pins. There is no further mask: the INTE bits are the enables. OVR does
not interrupt.

11. Latencies
=============

P is the first-flop edge of the named pin change (section 7); "from the pin change" counts
clk_i periods to the edge at which the output changes (+1 when the first flop resolves
late). APB events count from the setup edge s of the transfer.

+---------------------------------------+-----------------------+-------------------------------+
| event                                 | output change at edge | latency                       |
+=======================================+=======================+===============================+
| STB fall to IBF high, latch loaded    | P + S                 | S < L <= S + 1 (+1)           |
+---------------------------------------+-----------------------+-------------------------------+
| STB rise to INTR high (INTE 1, byte   | P + S                 | S < L <= S + 1 (+1)           |
| waiting)                              |                       |                               |
+---------------------------------------+-----------------------+-------------------------------+
| ACK fall to OBF_N high                | P + S                 | S < L <= S + 1 (+1)           |
+---------------------------------------+-----------------------+-------------------------------+
| ACK rise to INTR high (INTE 1, OBF 0) | P + S                 | S < L <= S + 1 (+1)           |
+---------------------------------------+-----------------------+-------------------------------+
| ACKA fall / rise to mode 2 drive on / | P + S                 | S < L <= S + 1 (+1)           |
| off                                   |                       |                               |
+---------------------------------------+-----------------------+-------------------------------+
| APB write to OBF_N low, INTR low,     | s + 1 (access edge)   | 1 period after the setup edge |
| new byte on ``pa_o`` / ``pb_o``       |                       |                               |
+---------------------------------------+-----------------------+-------------------------------+
| APB read to IBF low, INTR low         | s (setup edge)        | 0                             |
+---------------------------------------+-----------------------+-------------------------------+
| bit set/reset to pin, INTE, INTR      | s + 1                 | 1                             |
+---------------------------------------+-----------------------+-------------------------------+
| mode set to pads and cleared state    | s + 1                 | 1                             |
+---------------------------------------+-----------------------+-------------------------------+
| ``irq_o``                             | same edge as INTR     | as INTR                       |
+---------------------------------------+-----------------------+-------------------------------+

12. Transfer rates
==================

Ceiling
-------

A strobed transfer needs one STB or ACK pulse, at least 2 T low and 2 T high: no mode
exceeds one transfer per 4 clk_i (75 M transfers/s at 300 MHz). Mode 1 input (and the input
half of mode 2) reaches it: with STB pulsed every P >= 4 periods, without waiting for IBF, and
one read of the port per strobe whose setup edge falls in (take_n, take_n+1] (after the take
edge of strobe n, at the latest at that of strobe n + 1), every byte is read once and OVR
stays 0.

Interlocked
-----------

Back to back with the handshake honoured: each side waits for the other. Measured with both
sides clocked by clk_i and nothing metastable: a side samples the block's outputs at an edge
and changes its pins, or starts its APB setup phase, in the period after it (so its first
flops take the change, or its setup edge falls, at the next edge). The peripheral holds STB
and ACK low for exactly the minimum (2 T; ACKA in mode 2: S + 2 T, taking the byte at the
edge at which it decides to raise ACKA) and strobes again as soon as it has seen IBF 0
(input) or OBF_N 0 (output); the CPU, with only the INTE of the direction measured set,
starts its read (input) or write (output) in the period after it sees ``irq_o`` = 1. One
transfer then takes:

==================  ==============================  ==================  ====================
mode                clk_i periods per transfer      transfers per clk   at 300 MHz, S = 2
==================  ==============================  ==================  ====================
1 input, 2 input    S + 6                           1 / (S + 6)         37.5 M/s
1 output            S + 7                           1 / (S + 7)         33.3 M/s
2 output            2 S + 7                         1 / (2 S + 7)       27.3 M/s
==================  ==============================  ==================  ====================

Per second: 300 MHz / (S + 6), / (S + 7), / (2 S + 7); for S = 3: 33.3, 30.0 and 23.1 M/s;
for S = 4: 30.0, 27.3 and 20.0 M/s.

Where the periods go (mode 1 input, STB falling after edge e): first flop at e + 1, IBF at
e + 1 + S; STB high again after e + 2, taken at e + 3 + S (INTR, ``irq_o``); the CPU sees it at
e + 4 + S and its setup edge e + 5 + S clears IBF; the peripheral sees IBF 0 at e + 6 + S and
strobes again. Mode 1 output, write at access edge A: the peripheral sees OBF_N low at A + 1,
ACK taken low at A + 2 + S, high at A + 4 + S (INTR); the CPU sees ``irq_o`` at A + 5 + S,
setup edge A + 6 + S, next access edge A + 7 + S. Mode 2 output adds S to the ACKA low time.

13. Bad input
=============

+----------------------------------------------+--------------------------------------------------+
| condition                                    | behaviour                                        |
+==============================================+==================================================+
| PORT_C write touching handshake bits         | those bits (and free inputs) ignored, free       |
|                                              | outputs written, accepted; a read gives status   |
+----------------------------------------------+--------------------------------------------------+
| bit set/reset of a handshake output or free  | nothing changes; accepted                        |
| input                                        |                                                  |
+----------------------------------------------+--------------------------------------------------+
| PORT_A / PORT_B write while the port is an   | ``pslverr_o``, nothing changes                   |
| input                                        |                                                  |
+----------------------------------------------+--------------------------------------------------+
| mode set during a handshake                  | aborted at the access edge: flags, latches, INTE |
|                                              | and OVR cleared, OBF_N pins high, IBF and INTR   |
|                                              | pins low; a strobe taken at that edge discarded  |
+----------------------------------------------+--------------------------------------------------+
| STB falls again while IBF is 1 (byte unread) | latch overwritten with the new byte (as the      |
|                                              | original), IBF stays 1, INTR falls until STB     |
|                                              | rises; OVR_A / OVR_B set in STATUS; cleared by   |
|                                              | writing 1 to it, by a mode set or reset (a set   |
|                                              | at the same edge as the clearing write wins)     |
+----------------------------------------------+--------------------------------------------------+
| STB fall taken at a read's setup edge        | read returns the old byte, the new one stays     |
|                                              | with IBF 1, no OVR                               |
+----------------------------------------------+--------------------------------------------------+
| ACK fall taken at a port write's access edge | write wins: OBF stays 1 for the new byte         |
+----------------------------------------------+--------------------------------------------------+
| port write while OBF is 1 (byte not taken)   | byte replaced, OBF stays 1, not recorded         |
+----------------------------------------------+--------------------------------------------------+
| ACK pulse with OBF 0                         | nothing but INTR low while ACK is seen low; in   |
|                                              | mode 2 the latch is driven while ACKA is low     |
+----------------------------------------------+--------------------------------------------------+
| STB or ACK pulse shorter than 2 T            | may be missed; if seen, a full pulse             |
+----------------------------------------------+--------------------------------------------------+
| STB already low at a mode set                | no capture until it rises and falls again        |
+----------------------------------------------+--------------------------------------------------+
| STB or ACK low when reset releases           | the synchronizers come up 1, so the pin is       |
|                                              | taken as a fall S + 1 edges after release; it    |
|                                              | acts only if a mode set using it came first      |
+----------------------------------------------+--------------------------------------------------+
| data changing inside the setup/hold window   | each bit may be taken old or new                 |
+----------------------------------------------+--------------------------------------------------+
| peripheral driving port A while              | a pad conflict outside the block; the input      |
| ``pa_oe_o`` = 1 (mode 2)                     | latch takes whatever ``pa_i`` shows              |
+----------------------------------------------+--------------------------------------------------+
| unmapped or unaligned address                | ``pslverr_o``, read data 0, nothing changes      |
+----------------------------------------------+--------------------------------------------------+
| write with ``pstrb_i`` not 1111 or nonzero   | ``pslverr_o``, nothing changes                   |
| reserved bits                                |                                                  |
+----------------------------------------------+--------------------------------------------------+
| ``reset_i`` mid-handshake                    | reset state at once (section 2): pads released,  |
|                                              | flags and latches 0, CONTROL 9BH                 |
+----------------------------------------------+--------------------------------------------------+

14. Units
=========

One module per file in ``rtl/ppi``, clock ``clk_i`` and active-low asynchronous ``rst_ni`` in
every unit but the top. Types and constants in ``bedrock_ppi_pkg``: ``ppi_byte_t`` (8 bits),
``ppi_grp_mode_e`` (GRP_MODE0, GRP_MODE1, GRP_MODE2), ``ppi_mode_t`` {a_mode, a_in, cu_in,
b_mode1, b_in, cl_in} decoded from the control word by ``ppi_decode``, the port C bit
positions and register indices, ``ppi_in_state_e`` (IN_IDLE, IN_STROBED, IN_FULL) and
``ppi_out_state_e`` (OUT_EMPTY, OUT_FULL). File list ``rtl/ppi/ppi.f`` (package first, then
the ``rtl/cdc`` synchronizers). "_d" outputs are combinational next-state values for the
edge ahead, so that pin flops change at the same edge as the state; every other output is a
flop.

``bedrock_ppi #(SYNC_STAGES = 2)``
  The pins of section 3. ``bedrock_reset_sync``, one ``bedrock_sync_bit`` (reset value 1) per
  pin input bit (24), and the units below. ELAB check: 2 <= SYNC_STAGES <= 4.

``bedrock_ppi_regs``
  APB4 completer (``psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, prdata_o,
  pready_o, pslverr_o``), CONTROL and the read mux. In: ``pa_sync_i, pb_sync_i`` (seen pins),
  ``in_latch_a_i, in_latch_b_i, out_latch_a_i, out_latch_b_i``, ``pc_view_i`` (port C as a
  read returns it), ``ovr_i[1:0]``. Out: ``mode_o`` (ppi_mode_t, current), ``mode_d_o`` (after
  the edge ahead), and strobes for the edge ahead: ``mode_set_o``, ``bsr_o`` with
  ``bsr_bit_o[2:0], bsr_value_o``, ``write_a_o, write_b_o, write_c_o`` with ``wdata_o``
  (accepted writes, access edge), ``read_a_o, read_b_o`` (reads, setup edge),
  ``ovr_clear_o[1:0]``.

``bedrock_ppi_strobe_in`` (one per port A, B)
  ``enable_i`` (the current mode assigns STB), ``mode_set_i, stb_i`` (seen STB level),
  ``data_i`` (seen port pins), ``read_i, ovr_clear_i``; ``latch_o, ibf_o, ovr_o``, ``ibf_d_o``
  and ``full_d_o`` (state FULL after the edge ahead). Holds the section 8 input state machine,
  the STB edge detector and the overrun bit.

``bedrock_ppi_strobe_out`` (one per port A, B)
  ``enable_i, mode_set_i, ack_i`` (seen ACK level), ``write_i``; ``obf_o, obf_d_o`` and
  ``ready_d_o`` (EMPTY after the edge ahead and ACK seen high). Holds the section 8 output
  state machine and the ACK edge detector.

``bedrock_ppi_port`` (one per port A, B)
  ``mode_set_i, write_i, data_i``, ``drive_d_i`` (the port is an output after the edge
  ahead), ``ack_gated_d_i`` (mode 2 after the edge ahead), ``ack_i``; ``port_o`` (output latch)
  and ``port_oe_o``.

``bedrock_ppi_port_c``
  ``mode_i, mode_d_i, mode_set_i, write_i, bsr_i, bsr_bit_i, bsr_value_i, data_i``,
  ``pins_i`` (seen port C), and from the handshakes ``ibf_a_d_i, full_a_d_i, obf_a_d_i,
  ready_a_d_i, ibf_b_d_i, full_b_d_i, obf_b_d_i, ready_b_d_i``; ``pc_o, pc_oe_o, irq_o`` and
  ``view_o`` (port C as a read returns it). Holds the free-bit latches, the three INTE
  flip-flops, INTRA and INTRB and the pad registers of port C.

15. Assertions in the RTL
=========================

Checked in simulation (``ASSERT`` macros, off in reset):

* APB: the access phase follows every setup phase with stable address, direction, data and
  strobes; ``pready_o`` only in the access phase, for one clock; ``pslverr_o`` only with
  ``pready_o``; ``prdata_o`` 0 outside it and changing only at a setup edge or back to 0; a
  write applied only in an accepted transfer;
* the group A mode field never holds the fourth code; CONTROL changes only at a mode set;
* IBF rises only at a taken STB fall in an enabled mode; the input latch changes only there
  or at a mode set; no STB fall is taken in STROBED;
* OBF rises only at an accepted write and falls only at a taken ACK fall or a mode set;
* port A drives in mode 2 only after ACKA was seen low; all drive enables of port A and of
  port B are equal; handshake inputs of port C are never driven;
* INTR only with its INTE set; ``irq_o`` is INTRA or INTRB.
