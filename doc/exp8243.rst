===================================
bedrock-exp8243 port expander
===================================

``bedrock_exp8243`` is an 8243-style I/O expander for bedrock-mcu: four 4-bit ports P4 to P7
behind the MCS-48 expander protocol on PROG, CS and a 4-bit bus (the MCU's P23:P20). It
runs on its own clock ``clk_i``, asynchronous to the MCU's ``xtal_clk``, and serves MOVD
A,Pp, MOVD Pp,A, ORLD Pp,A and ANLD Pp,A unchanged.

References, cited by title and section:

* [MCU] *bedrock-mcu specification*, sections "Machine cycle" (expander sequence) and
  "Top-level ports" (pads).
* [MCS48] Intel, *MCS-48 Family of Single Chip Microcomputers User's Manual*, chapter
  "Instruction Set", expander port instructions (MOVD, ANLD, ORLD).

.. contents::
   :depth: 2

1. Block diagram
================

::

                           clk_i domain
   reset_i ---> [reset sync] ---> rst_n (every flop below)

   prog_i  ---> [sync] --+
   cs_ni   ---> [sync] --+--> sequencer: edge detect, command capture, low count,
   bus_i   ---> [sync]x4 +       read drive, update strobe, short-PROG status
   short_prog_clear_i -> [sync] -+        |           |                |
                                          |           |                +--> short_prog_o
                                          |           +--> bus_o[3:0], bus_oe_o
                                          v update / release (port, code, data)
   p4_i..p7_i -> [sync]x16 -> pin levels  port P4 | P5 | P6 | P7: latch and direction
                    (to the read mux)             +--> p4_o, p4_oe_o .. p7_o, p7_oe_o

Every input but ``clk_i`` is asynchronous and enters a ``bedrock_sync_bit`` of
``SYNC_STAGES`` flops. The bus is never used as a value straight from its synchronizers:
it is taken only at the fixed capture points of section 6, where the protocol holds it
stable. Every output is a flop.

2. Clocks and reset
===================

=========  ==============  ========================================================
clock      target (ASAP7)  holds
=========  ==============  ========================================================
clk_i      300 MHz         everything; no ratio to ``xtal_clk`` is assumed beyond
                           the limits of section 8
=========  ==============  ========================================================

``reset_i`` is active high and asynchronous. ``bedrock_reset_sync`` turns it into the
internal active-low reset: asserted at once, released after ``SYNC_STAGES`` clk_i edges.
Every flop is reset; nothing relies on an initial value.

Reset state (reached asynchronously, so a reset in mid-sequence releases the bus at once):

===================  ===========================================================
signal               after reset
===================  ===========================================================
pN_o                 0000 (every latch 0)
pN_oe_o              0000 (every port an input)
bus_o, bus_oe_o      0000, 0 (bus released)
short_prog_o         0
sequencer            idle
===================  ===========================================================

Synchronizer reset values: PROG 0, CS 1, bus and port pins 1, clear 0. PROG resets to 0 so
that a PROG already low when reset releases is never taken as a fall: a pulse is recognized
only after PROG has been seen high (section 10).

3. Parameters
=============

==============  =======  ===============================  ===================================
parameter       default  legal range (checked at elab)    meaning
==============  =======  ===============================  ===================================
SYNC_STAGES     2        2..4                             flops in every synchronizer
PROG_MIN_LOW    8        2..READ_DELAY                    W: synchronized PROG low periods
                                                          for a pulse to be accepted
READ_DELAY      15       4..1023                          D: clk_i periods from the
                                                          synchronized PROG fall to the read
                                                          drive start
==============  =======  ===============================  ===================================

Below, N = SYNC_STAGES, W = PROG_MIN_LOW, D = READ_DELAY, T = clk_i period, X = xtal_clk
period. READ_DELAY sets the band of clock ratios the block works in (section 8); the
defaults centre that band on f_clk = f_xtal.

4. Pins
=======

Module ``bedrock_exp8243``. All inputs but ``clk_i`` are asynchronous.

======================  ===  =====  =========================================================
pin                     dir  width  meaning
======================  ===  =====  =========================================================
clk_i                   in   1      block clock
reset_i                 in   1      reset, active high, asynchronous
prog_i                  in   1      PROG from the MCU, idles high; a low pulse is one command
cs_ni                   in   1      chip select, active low
bus_i                   in   4      level of P23:P20 as the lines show it (bit 3 = P23)
bus_o                   out  4      read data; 0000 while ``bus_oe_o`` is 0
bus_oe_o                out  1      drive enable of all four bus lines (push-pull while 1)
p4_o .. p7_o            out  4      port latch value
p4_oe_o .. p7_oe_o      out  4      drive enable per bit; all four bits of a port are equal
p4_i .. p7_i            in   4      port pin levels
short_prog_o            out  1      sticky: a selected PROG pulse shorter than the minimum
                                    was ignored
short_prog_clear_i      in   1      clears ``short_prog_o`` while high (level)
======================  ===  =====  =========================================================

Pads follow the house rule: value, drive enable and input level per bit. A port's pads
are driven (``pN_oe_o = 1111``) with ``pN_o`` while it is an output and released
(``pN_oe_o = 0000``) while it is an input; ``pN_o`` keeps the latch either way.

Command nibble on the bus at PROG's fall ([MCS48], expander port instructions):

=========  ==========  ==============================================================
bus bits   field       values
=========  ==========  ==============================================================
3:2        code        00 read (MOVD A,Pp), 01 write (MOVD Pp,A), 10 OR (ORLD Pp,A),
                       11 AND (ANLD Pp,A)
1:0        port        0..3 = P4..P7
=========  ==========  ==============================================================

Two bits each: no code or port outside these exists.

5. The MCU side
===============

What the MCU does, from [MCU] "Machine cycle", with t = 0 at PROG's fall and X the
xtal_clk period. This block changes none of it.

==========  =========  ==================================================================
MCU state   t          bus P23:P20 and PROG
==========  =========  ==================================================================
C1 S14      -5 X       bus shows {code, port} (a 1 bit released to the pull-up, a 0 bit
                       driven low)
C1 S19      0          PROG falls
C1 S29      +10 X      write, OR, AND: bus shows the data nibble A[3:0]; read: bus
                       released by the MCU
C2 S18      +29 X      read: the MCU samples the bus
C2 S20      +31 X      PROG rises (low for 31 X; write data set up 21 X before the rise)
C2 S29      +40 X      bus returns to the MCU's P2 latch (write data held 9 X after the
                       rise); after a write, OR or AND, a line driven low during the data
                       phase whose latch bit is 1 gets a strong pull-up (value 1, drive 1)
                       for 6 X; after a read (lines released) there is none
==========  =========  ==================================================================

::

   t (X)      -5        0          10                   29   31        40
   prog_i   ‾‾‾‾‾‾‾‾‾‾‾‾\__________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   bus      latch |{code,port}| write: A[3:0] ........................| latch
                              | read: MCU released, expander may drive | latch
                                                          ^ MCU samples (read)

So: the command is valid from -5 X to +10 X; for a read the expander may drive only
inside [+10 X, +40 X) and its data must be stable at +29 X; write data are valid from
+10 X to +40 X. The next PROG fall comes no sooner than +60 X.

6. Protocol in clk_i periods
============================

Edges and names
---------------

Edges are clk_i rising edges, counted in clk_i periods. A pin change is taken by the
first flop of its synchronizer at the first edge after it, or one edge later when that
flop goes metastable and resolves to the old value. The synchronizer output shows it
N - 1 edges after the first flop took it.

==========  ===============================================================================
name        edge
==========  ===============================================================================
S_F         the edge at which PROG's first synchronizer flop takes the 0 of a fall
F           S_F + (N - 1): synchronized PROG is 0 from this edge
S_R, R      the same for the following rise: synchronized PROG is 1 from R = S_R + (N - 1)
n           R - F: the pulse's low width in synchronized periods
==========  ===============================================================================

A flop that loads a synchronized copy at edge E takes the pin as its first flop took it at
E - N. In simulation, where nothing goes metastable, S_F is the first edge after the pin
change. A pin change at the same instant as an edge is undefined (either edge).

Sequence
--------

The sequencer is idle until it sees synchronized PROG go from 1 to 0 (in the period after
F). Then:

=========  ====================================================================================
edge       action
=========  ====================================================================================
F + 1      if synchronized CS is 0: the command {code, port} is taken from the synchronized
           bus and a sequence starts; else the pulse is ignored (section 10)
F + k      the low count becomes k (1 <= k <= D; it stops at D) for as long as synchronized
           PROG stays 0
F + W      the pulse is *accepted*. Read: the addressed port becomes an input
F + D      read only: ``bus_o`` takes the addressed port's synchronized pin levels and
           ``bus_oe_o`` rises; both then hold until the release
R + 1      end of the sequence (idle again). ``bus_oe_o`` falls and ``bus_o`` returns to
           0000. Write, OR, AND, if accepted: the data nibble is taken from the synchronized
           bus and the addressed port's latch and direction change (section 7). Not accepted
           (n < W): nothing changes and ``short_prog_o`` is set
=========  ====================================================================================

Acceptance at F + W means synchronized PROG was 0 after each of the W edges F .. F + W - 1;
the pulse is accepted if and only if n >= W. A read whose PROG rises before F + D
(W <= n < D) makes its port an input but never drives the bus. With W = D, acceptance and
drive start fall on the same edge.

A synchronized CS of 1 in the period before any edge of a sequence from F + 2 to R + 1 ends
the sequence at that edge instead: the bus is released, no latch or direction changes from
then on (a read accepted before keeps its port an input), ``short_prog_o`` is not touched,
and the rest of the PROG pulse is ignored.

Capture points
--------------

Each capture takes the pin as its synchronizer's first flop saw it, so the bus, CS and PROG
are all sampled at the same clk_i edge:

==================================  ==============  =========================================
what                                loaded at edge  pin as its first flop took it at edge
==================================  ==============  =========================================
command {code, port}, CS            F + 1           S_F (the edge PROG's flop took the 0)
CS, each later check                F + k + 1       S_F + k, k = 1 .. n
read data (pin levels)              F + D           S_F + D - 1
write / OR / AND data, CS           R + 1           S_R (the edge PROG's flop took the 1)
==================================  ==============  =========================================

Setup/hold rule, in clk_i periods: the command and CS must be stable from before PROG's
fall until 2 T after it (S_F is at most 2 T after the fall, counting the late flop); the
write data and CS must be stable from before PROG's rise until 2 T after it; CS must stay
low in between. The MCU's 5 X setup and 10 X hold cover the command and its 21 X setup and
9 X hold cover the data inside the limits of section 8.

Timing diagram
--------------

Example with N = 2, W = 3, D = 5 (small values to fit; PROG's width is not to scale), one
read and one write drawn over each other, the port an output before the read. The pin
falls just before edge 0 and rises just before edge 9; nothing goes metastable.

::

   clk_i edge       -1  0   1   2   3   4   5   6   7   8   9   10  11  12
   prog_i           ‾‾\___________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   PROG stage 1     ‾‾‾‾\___________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   PROG synced      ‾‾‾‾‾‾‾‾\___________________________________/‾‾‾‾‾‾‾‾‾‾
   bus_i            {code,port} ....| data (write, OR, AND) or released (read)
   command              ^ taken at S_F = 0, loaded at F + 1 = 2
   sequence         ____________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______
   low count                    1   2   3   4   5   5   5   5   5
   accepted         ____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______
   read: pN_oe_o    ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\__________________________________
   read: bus_oe_o   ____________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______
   write: pN_oe_o   ________________________________________________/‾‾‾‾‾‾
   write: pN_o      old latch ......................................| new
                        S_F  F          F+W     F+D         S_R R   R+1

Here F = 1, F + W = 4, F + D = 6, R = 10, n = 9. The write data are taken as the bus stood
at S_R = 9 and appear on the port at R + 1 = 11.

7. Commands and port direction
==============================

A port changes only through a selected pulse (CS low from F + 1 up to the edge of the
change) that is accepted, and only the addressed port. Each pulse changes at most one
port, once.

=============  ==========  ===================================  ==========================
event          edge        addressed port's latch               its direction
=============  ==========  ===================================  ==========================
reset          at once     0000 (every port)                    input (every port)
read           F + W       unchanged                            input
write          R + 1       data                                 output
OR             R + 1       latch OR data                        output
AND            R + 1       latch AND data                       output
ignored pulse  \-          unchanged                            unchanged
=============  ==========  ===================================  ==========================

"data" is the nibble of section 6's last capture. OR and AND act on the latch, not on the
pin levels. A port made an input keeps its latch; a later OR or AND works on it. A read
returns the pins' levels, not the latch: from F + W the port is released, so with
D - W >= N + 1 (true for the defaults) the read data are the levels the pins show with the
port released.

8. Clock limits
===============

Conditions
----------

Every expander instruction works when all of these hold (times from PROG's fall, each
edge counted with its synchronizer flop resolving one edge late where that is worse):

====  =========================================  ==============================  ===================
\#    requirement                                worst case                      ratio r = X / T
====  =========================================  ==============================  ===================
1     command taken inside its hold              S_F <= 2 T < 10 X               r > 1/5
2     the MCU's pulse is accepted                31 X >= (W + 1) T               r >= (W + 1) / 31
3     no read drive before the MCU releases      F + D > (N - 1 + D) T >= 10 X   r <= (N - 1 + D)/10
4     read data stable at the MCU's sample       F + D <= (N + 1 + D) T < 29 X   r > (N + 1 + D) / 29
5     bus released before the MCU takes it back  R + 1 <= 31 X + (N + 2) T       r > (N + 2) / 9
                                                 < 40 X
6     write data taken inside their hold         S_R <= 31 X + 2 T < 40 X        r > 2 / 9
====  =========================================  ==============================  ===================

The read data are the pin levels as their synchronizers show them at F + D (the pins as
they stood at S_F + D - 1); condition 4 is only about when the bus settles. Condition 2
never binds with legal parameters (W <= D makes it weaker than 4), nor do 1 and 6 (weaker
than 5). The conditions leave no margin for pad and board delays or the MCU's input setup
at its sample; the integrator keeps some inside the band.

A pulse-to-pulse gap needs no condition: the sequence is idle again at R + 1, well inside
the MCU's 29 X of PROG high.

Formulas
--------

With r = f_clk / f_xtal:

::

   slowest clk_i:  r  >  max( (SYNC_STAGES + READ_DELAY + 1) / 29 ,  (SYNC_STAGES + 2) / 9 )

   fastest clk_i:  r  <=  (SYNC_STAGES + READ_DELAY - 1) / 10

For a wanted ratio r, any READ_DELAY with 10 r - SYNC_STAGES + 1 <= READ_DELAY <
29 r - SYNC_STAGES - 1 works, provided r > (SYNC_STAGES + 2) / 9.

Figures
-------

Defaults PROG_MIN_LOW = 8, READ_DELAY = 15; the MHz columns are for xtal_clk at 300 MHz, the
MCU's target:

===========  ================  ==================  =============  =============
SYNC_STAGES  slowest r (>)     fastest r (<=)      clk_i min      clk_i max
===========  ================  ==================  =============  =============
2            18/29 = 0.621     16/10 = 1.6         > 186.2 MHz    480 MHz
3            19/29 = 0.655     17/10 = 1.7         > 196.6 MHz    510 MHz
4            20/29 = 0.690     18/10 = 1.8         > 206.9 MHz    540 MHz
===========  ================  ==================  =============  =============

In clk_i periods at SYNC_STAGES = 2: T < 29 X / 18 = 1.61 X (slowest) and T >= 10 X / 16 =
0.625 X (fastest). With the defaults condition 4 binds the slow end; condition 5 binds it
only for READ_DELAY <= 9 (SYNC_STAGES = 2), <= 12 (3) or <= 14 (4).

9. Minimum PROG low width and status
====================================

A selected pulse (CS low at F + 1 and throughout) is accepted if and only if n >= W
synchronized periods. At the pins, a PROG low of width w:

==============================  ==============================================================
pin low width w                 result
==============================  ==============================================================
w >= (W + 1) T                  always accepted (n >= W)
(W - 2) T <= w < (W + 1) T      accepted, or ignored and recorded, by phase and metastability
w < (W - 2) T                   always ignored; recorded whenever the synchronizer saw it
                                (n >= 1), which is certain for w >= 2 T; a pulse it never
                                saw cannot be recorded
==============================  ==============================================================

The bounds come from floor(w / T) - 1 <= n <= floor(w / T) + 2. With the defaults and
SYNC_STAGES = 2: accepted from 9 T, ignored below 6 T; the MCU's 31 X pulse is 19.2 T at the
slowest clock and 49.6 T at the fastest.

``short_prog_o`` is set at R + 1 of a selected pulse with n < W and stays set until reset
or a clear. ``short_prog_clear_i`` passes a ``SYNC_STAGES`` synchronizer; each edge at which
the synchronized clear is 1 clears the bit, except that a short pulse ending at the same
edge sets it (set wins). A clear held high therefore leaves the bit set for exactly one
period after a short pulse. A pulse ignored because CS was high, or ended by CS, is not
recorded.

10. Bad input
=============

+-----------------------------------------------+------------------------------------------------+
| condition                                     | behaviour                                      |
+===============================================+================================================+
| PROG falls with CS high (synchronized CS 1 at | pulse ignored: no capture, no change, not      |
| F + 1)                                        | recorded                                       |
+-----------------------------------------------+------------------------------------------------+
| CS rises during a sequence (synchronized CS 1 | sequence ended at that edge: bus released, no  |
| at an edge F + 2 .. R + 1)                    | update; a read accepted before stays an input; |
|                                               | not recorded                                   |
+-----------------------------------------------+------------------------------------------------+
| PROG low for n < W synchronized periods (CS   | ignored: no drive, no latch or direction       |
| low)                                          | change; ``short_prog_o`` set at R + 1          |
+-----------------------------------------------+------------------------------------------------+
| PROG glitch the synchronizer never sees       | nothing happens                                |
+-----------------------------------------------+------------------------------------------------+
| PROG rises after acceptance, before F + D     | read: port made an input, bus never driven     |
| (read)                                        |                                                |
+-----------------------------------------------+------------------------------------------------+
| PROG already low when reset releases          | ignored until PROG has been seen high; the     |
|                                               | next fall starts a sequence                    |
+-----------------------------------------------+------------------------------------------------+
| reset_i during a sequence                     | reset state at once (bus released, ports       |
|                                               | inputs, latches 0, status 0); the MCU reads    |
|                                               | 1111 from its pull-ups or loses its write;     |
|                                               | the rest of the pulse is ignored               |
+-----------------------------------------------+------------------------------------------------+
| short pulse and clear at the same edge        | ``short_prog_o`` set (set wins)                |
+-----------------------------------------------+------------------------------------------------+
| PROG goes high briefly inside a pulse, long   | the pulse ends there (rise at R) and the next  |
| enough to be seen                             | fall starts a new sequence with whatever the   |
|                                               | bus shows then                                 |
+-----------------------------------------------+------------------------------------------------+
| bus or CS changing at a capture point (clock  | that nibble may take old or new bits, each on  |
| outside section 8's limits)                   | its own; still at most one update per pulse    |
+-----------------------------------------------+------------------------------------------------+
| code or port outside the defined values       | impossible (two bits each)                     |
+-----------------------------------------------+------------------------------------------------+

11. Unit interfaces
===================

One module per file in ``rtl/exp8243``, ``clk_i`` and active-low asynchronous ``rst_ni``
unless noted. Types from ``bedrock_exp8243_pkg``: ``nibble_t`` (4 bits), ``exp_code_e``
(EXP_READ = 0, EXP_WRITE = 1, EXP_OR = 2, EXP_AND = 3), ``exp_cmd_t`` {code, port[1:0]}.
File list ``rtl/exp8243/exp8243.f`` (package first, then the ``rtl/cdc`` synchronizers).

``bedrock_exp8243 #(SYNC_STAGES = 2, PROG_MIN_LOW = 8, READ_DELAY = 15)``: the pins of
section 4. ``bedrock_reset_sync`` for the reset, one ``bedrock_sync_bit`` per input bit
(23), the sequencer and four ports.

``bedrock_exp8243_seq #(PROG_MIN_LOW = 8, READ_DELAY = 15)``: ``clk_i, rst_ni``;
synchronized inputs ``prog_i, cs_ni, bus_i (nibble_t), pins_i[3:0] (nibble_t)``
(index = port), ``clear_i``; ``bus_o (nibble_t)``, ``bus_oe_o``, ``short_prog_o``
(registered); ``update_o``, ``release_o``, ``cmd_o (exp_cmd_t)``, ``data_o (nibble_t)``.
``update_o`` is high in the period before the R + 1 edge of an accepted write, OR or AND
and ``release_o`` in the period before the F + W edge of a read (combinational, for the
ports to act on that edge); ``cmd_o`` is the captured command (registered), ``data_o`` the
synchronized bus. ELAB checks: 2 <= PROG_MIN_LOW <= READ_DELAY, 4 <= READ_DELAY <= 1023.

``bedrock_exp8243_port``: ``clk_i, rst_ni, update_i, code_i (exp_code_e), data_i
(nibble_t), release_i, latch_o (nibble_t), oe_o[3:0]`` (both registered). update_i loads
data, latch OR data or latch AND data by code_i (EXP_READ leaves the latch) and makes the
port an output; release_i makes it an input; update_i and release_i are never high
together.

12. Assertions in the RTL
=========================

Checked in simulation (``ASSERT`` macros, off in reset), stated on the synchronized signals:

* ``bus_oe_o`` is 1 only in a read's sequence from F + D, only while the registered
  synchronized PROG is 0, and it falls at the edge after synchronized PROG or CS is seen 1;
* at most one port update per PROG pulse, only at a synchronized rise and only when
  accepted;
* a port changes direction only to output at its own update and only to input at its own
  read acceptance; all four drive enables of a port are equal; a latch changes only at its
  own update;
* ``update_o`` and ``release_o`` are never high together, and each addresses the captured
  port.
