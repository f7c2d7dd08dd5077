===================================
bedrock-mcu line-side input scanner
===================================

``bedrock_scanner`` scans a matrix of line-side contacts, ROWS rows by COLS columns, debounces
every contact and reports each debounced change as one beat on a valid/ready event stream. The
debounced levels are readable over APB4, events can be masked per line, and ``irq_o`` flags
events, dropped events and finished scans.

.. contents::
   :depth: 2

1. Block diagram
================

::

                 +-------------------- sequencer ---------------------+
   APB4 <--> register file      scan start, row drive, settle,       |--> scan_o, scan_oe_o
             (shadow set,       period, capture strobe, active set   |
              IRQ, STATE,       +-------------------------------------+
              MASK, counters)                 | capture, start, active DEBOUNCE / MASK, stamp
                  ^                           v
   sense_i --[sync x COLS]--> row buffer --> column walker --> read / modify / write of the
                                                              debounce state memory (flop RAM,
                                                              ROWS x COLS words) --> event
                                                              --> event FIFO --> evt_* stream
   reset_i --[reset sync]--> rst_ni                                               irq_o

Four units: the sequencer (timing of scans and rows, configuration apply), the debouncer
(row buffer, walker, state memory, events), the event FIFO and the register file. Every output
pin is a flop output.

2. Parameters
=============

===========  =======  =======================  ============================================
parameter    default  legal (checked at elab)  meaning
===========  =======  =======================  ============================================
ROWS         8        2..16                    driven rows
COLS         8        2..16                    sensed columns
EVT_DEPTH    16       2..64                    event FIFO depth in beats, its output
                                               register included
SYNC_STAGES  2        2..4                     flops in each column synchronizer and in the
                                               reset synchronizer (called S below)
===========  =======  =======================  ============================================

N = ROWS x COLS lines. The line of row r, column c has index ``L = r x COLS + c``.

3. Ports
========

==============  ===  ==========  =======  ===================================================
port            dir  width       domain   meaning
==============  ===  ==========  =======  ===================================================
clk_i           in   1           \-       clock
reset_i         in   1           async    reset, active high; asserts at once, releases
                                          after S clk_i edges
scan_o          out  ROWS        clk_i    row pad value: 0 on the driven row, 1 elsewhere
scan_oe_o       out  ROWS        clk_i    row pad drive enable: 1 on the driven row only
sense_i         in   COLS        async    column levels (external pull-ups)
psel_i ...      \-   \-          clk_i    APB4 completer, listed below the table
evt_valid_o     out  1           clk_i    event beat valid
evt_ready_i     in   1           clk_i    the sink takes the beat
evt_data_o      out  26          clk_i    event beat (``scan_evt_beat_t``, section 6)
irq_o           out  1           clk_i    interrupt, level: any IRQ_STATUS bit set whose
                                          IRQ_EN bit is 1
==============  ===  ==========  =======  ===================================================

APB4: ``psel_i, penable_i, pwrite_i, paddr_i[11:0]`` (byte address, registers are words at
multiples of 4), ``pwdata_i[31:0], pstrb_i[3:0]`` (a write needs all four set), ``pprot_i[2:0]``
(ignored), ``prdata_o[31:0], pready_o, pslverr_o``.

Rows and columns
----------------

A driven row is pulled low (``scan_o = 0``, ``scan_oe_o = 1``); every other row is released
(``scan_o = 1``, ``scan_oe_o = 0``), so two closed contacts in one column never short a driven
row against a driven one. At most one row is driven at any time; none is driven outside a scan,
while disabled and in reset. A closed contact at (r, c) pulls column c low while row r is
driven; an open one leaves it at its pull-up. Levels are reported as sensed: **1 = open, 0 =
closed**. Three closed contacts on the corners of a rectangle make the fourth look closed
(ghosting); a matrix that needs more than two contacts closed at once needs series diodes.

Each column enters its own ``bedrock_sync_bit`` (reset value 1). The columns are independent
levels, not a bus: a column caught while changing resolves to either level and is debounced
like any other sample.

4. Scan timing
==============

Notation: edges are clk_i rising edges; "before an edge" means the value just before it. A
scan starts at edge A. SET = SETTLE, P = SCAN_PERIOD, D = DEBOUNCE (the active set, section 5).

+-------------------------------------+------------------------------------------------------+
| edge                                | what happens                                         |
+=====================================+======================================================+
| A + r x SET (r = 0..ROWS-1)         | row r becomes the driven row                         |
+-------------------------------------+------------------------------------------------------+
| A + (r+1) x SET, the *capture edge* | the first synchronizer flop of every column takes    |
| K_r of row r                        | ``sense_i``: these are row r's samples; row r+1      |
|                                     | becomes the driven row (after the last row: none)    |
+-------------------------------------+------------------------------------------------------+
| K_r + S                             | row r's samples, out of the synchronizers, enter the |
|                                     | row buffer                                           |
+-------------------------------------+------------------------------------------------------+
| K_r + S + 1 + c (c = 0..COLS-1)     | line (r, c): its state is read from the memory       |
+-------------------------------------+------------------------------------------------------+
| K_r + S + 2 + c                     | line (r, c): new state written, STATE bit updated    |
+-------------------------------------+------------------------------------------------------+
| K_r + S + 3 + c                     | line (r, c): its event, if any, offered to the FIFO  |
+-------------------------------------+------------------------------------------------------+
| A + T_busy - 1, the *done edge*     | last line's event offered; IRQ_STATUS.SCAN_DONE sets |
+-------------------------------------+------------------------------------------------------+
| A + max(P, T_busy)                  | next scan start (while enabled)                      |
+-------------------------------------+------------------------------------------------------+

::

   T_busy = ROWS x SETTLE + SYNC_STAGES + COLS + 3

   scan period T_p = max(SCAN_PERIOD, T_busy)       clk_i periods, scan start to scan start

SETTLE >= COLS (a write check), so one row's COLS lines are done before the next row's samples
enter the row buffer. A row is driven for exactly SETTLE clocks; its samples are the pin levels
at its last driven edge, the same edge that moves the drive on. Example at the defaults (8 x 8,
S = 2, SETTLE = 64): T_busy = 525 clocks; with SCAN_PERIOD = 10000H the period is 65536 clocks
(218.5 us at 300 MHz).

::

   edge            A            A+SET         A+2SET              done  A+T_p
   scan_o[0]    ‾‾‾\____________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___
   scan_o[1]    ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____________/‾‾‾‾‾‾‾ ... (row ROWS-1) ‾‾‾‾‾‾‾‾‾‾‾‾‾
   capture                       ^ K_0         ^ K_1
   row 0 lines                   |<-- S -->|<- COLS read/write/offer ->|
   SCAN_COUNT   k               | k+1 .......................................| k+2

Debounce rule
-------------

Each line has a state {stable level, count} in the state memory (5-bit count). Once per scan,
at its read/write edges, with s the line's sample of this scan:

=======================================  ==================================================
sample                                   new state
=======================================  ==================================================
s = stable                               count = 0
s /= stable, count + 1 >= D              stable = s, count = 0; *change*: an event with the
                                         new level, unless the line is masked
s /= stable, count + 1 < D               count = count + 1
=======================================  ==================================================

A new level is taken at the D-th consecutive scan that samples it; D = 1 takes every change at
once. A level seen in fewer than D consecutive scans is never taken, so with a steady period
T_p a pulse or bounce shorter than ``(D - 1) x T_p`` is never reported, and a level that lasts
at least ``(D + 1) x T_p`` always is, exactly once. If D is lowered while counts are running, a
count already at or above the new D - 1 takes the level at its line's next differing sample.

After reset every line is {stable = 1, count = 0} (the state memory is cleared by the
sequence in section 5) and every STATE bit is 1.

Detection latency
-----------------

For line (r, c), let scan n0 be the first scan whose capture edge K_r samples the new level,
with the level steady from then on and the period steady at T_p. The event carries timestamp
n0 + D - 1 and is offered to the FIFO at edge

::

   K_r(n0) + (D - 1) x T_p + S + 3 + c  =  A(n0 + D - 1) + (r + 1) x SETTLE + S + 3 + c

From the pin change at time t, with K_r(n0) - t in (0, T_p] (one more T_p when the change
falls into the capture's setup/hold window and the flop resolves to the old level):

::

   (D - 1) x T_p + S + c + 3  <  latency to the FIFO  <=  D x T_p + S + c + 3   (+ T_p)

The beat is on ``evt_valid_o`` from that edge on if the FIFO was empty (or its only beat left
at that edge); otherwise after the beats ahead of it.

5. Configuration and sequencing
===============================

Shadow set and apply
--------------------

ENABLE (CTRL), SCAN_PERIOD, SETTLE, DEBOUNCE and the MASK words form the *shadow set*; the
sequencer and the debouncer use only the *active set*. An accepted CTRL write is a commit: it
sets STATUS.CFG_PENDING. While CFG_PENDING is 1 the shadow set is frozen: writes to CTRL,
SCAN_PERIOD, SETTLE, DEBOUNCE and MASKw are refused. The whole shadow set is copied to the
active set, and CFG_PENDING clears, at the first *apply edge* after the commit:

================================  ========================================================
sequencer at the commit           apply edge
================================  ========================================================
idle (active ENABLE = 0)          max(W, N) + 1: the edge after the commit's access edge W,
                                  or after the memory clear if that is still running
scanning (active ENABLE = 1)      the next scan start, A + max(P, T_busy) of the old set
================================  ========================================================

At an apply edge with the new ENABLE = 1 a scan starts at that very edge with the new set, and
its period is the new one; with ENABLE = 0 the sequencer goes idle instead (no scan). So the
configuration changes only at a scan start, never mid-scan, and all fields change together.
Disabling lets the current scan and its period run out; the debounce state is kept, and a
later enable continues from it. A scan start that finds no commit pending keeps the active
set.

Reset and memory clear
----------------------

``reset_i`` releases the internal reset S edges after it falls. Then the debouncer writes
{stable = 1, count = 0} to the N state words at edges 1..N after the release (STATUS.INIT = 1
before edge N), and no scan starts before edge N + 1. A commit made before then waits
(CFG_PENDING = 1). Reset in mid-scan releases every row at once (``scan_o = 1``, ``scan_oe_o
= 0``), empties the FIFO (``evt_valid_o = 0``), clears IRQ_STATUS, the counters and the
overflow bit, returns every register to its reset value, and clears the state memory again
after release: nothing of the interrupted scan survives.

Scan counter
------------

SCAN_COUNT (16 bits) counts the scans started since reset, wrapping. The scan started at the
edge where SCAN_COUNT goes from k to k + 1 is scan k, and its events carry timestamp k (mod
2^16).

6. Events
=========

Beat ``scan_evt_beat_t``, 26 bits, MSB first:

=====  =========  ====================================================================
bits   field      meaning
=====  =========  ====================================================================
25     overflow   1: at least one beat was dropped since the previous beat written
24     level      the new debounced level (1 open, 0 closed)
23:16  line       line index L = r x COLS + c
15:0   stamp      number of the scan that took the new level (SCAN_COUNT - 1 during it)
=====  =========  ====================================================================

The FIFO holds EVT_DEPTH beats, its output register included; ``evt_valid_o`` and
``evt_data_o`` are that register. A beat leaves at an edge with ``evt_valid_o`` and
``evt_ready_i`` high. Beats leave in the order they were written. A beat offered at edge E:

* if the FIFO holds EVT_DEPTH beats before E (a beat leaving at E does not make room), the
  beat is *dropped*: the sticky overflow bit sets, IRQ_STATUS.DROP sets, EVT_DROPS adds one;
* otherwise it is *written* with overflow = the sticky bit, the sticky bit clears, and
  IRQ_STATUS.EVENT sets.

At most one beat is offered per clock. A masked line's change offers nothing (no drop, no
count) but still updates its state and STATE bit. ``evt_valid_o`` never falls without a
transfer, and ``evt_data_o`` is stable while ``evt_valid_o`` is high and ``evt_ready_i`` low.

7. Registers
============

Reset values in hexadecimal. Access: RW, RO, W1C (write one to clear), S (shadow, section 5).
Reserved bits read 0; a write with any reserved bit set is refused. W = ceil(N / 32) is the
number of MASK and STATE words (2 at the defaults).

+----------+-------------+--------+---------------------------------------------------+-----------+
| offset   | register    | access | fields                                            | reset     |
+==========+=============+========+===================================================+===========+
| 00H      | CTRL        | RW, S  | [0] ENABLE; an accepted write commits             | 00000000  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 04H      | STATUS      | RO     | [0] RUNNING (active ENABLE), [1] CFG_PENDING,     | 00000004  |
|          |             |        | [2] INIT (state memory being cleared),            |           |
|          |             |        | [3] SCANNING (from a scan start to its done edge) |           |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 08H      | IRQ_STATUS  | W1C    | [0] EVENT (a beat written), [1] DROP (a beat      | 00000000  |
|          |             |        | dropped), [2] SCAN_DONE (a done edge passed)      |           |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 0CH      | IRQ_EN      | RW     | [2:0] one enable per IRQ_STATUS bit               | 00000000  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 10H      | SCAN_PERIOD | RW, S  | [23:0] P, clk_i periods                           | 00010000  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 14H      | SETTLE      | RW, S  | [15:0] SETTLE, clk_i periods                      | 00000040  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 18H      | DEBOUNCE    | RW, S  | [4:0] D, scans                                    | 00000004  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 1CH      | SCAN_COUNT  | RO     | [15:0] scans started since reset                  | 00000000  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 20H      | EVT_DROPS   | RO     | [15:0] beats dropped since reset, saturating      | 00000000  |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 40H + 4w | MASKw       | RW, S  | bit b: 1 = no events for line 32w + b             | 00000000  |
| (w < W)  |             |        | (bits of lines >= N reserved)                     |           |
+----------+-------------+--------+---------------------------------------------------+-----------+
| 60H + 4w | STATEw      | RO     | bit b: debounced level of line 32w + b            | lines < N |
| (w < W)  |             |        | (bits of lines >= N read 0)                       | set to 1  |
+----------+-------------+--------+---------------------------------------------------+-----------+

Every other offset (including MASKw and STATEw with w >= W) is unmapped. Reading a shadow
register returns the shadow value; STATUS.RUNNING shows the active ENABLE. IRQ_EN and
IRQ_STATUS act at once and are not part of the shadow set.

Write checks (a failed check refuses the write: ``pslverr_o``, nothing changes):

+--------------+------------------------------------------------------+
| register     | accepted values                                      |
+==============+======================================================+
| any write    | ``pstrb_i = 1111``; reserved bits 0                  |
+--------------+------------------------------------------------------+
| CTRL, shadow | CFG_PENDING = 0                                      |
| registers    |                                                      |
+--------------+------------------------------------------------------+
| SCAN_PERIOD  | any 24-bit value (below T_busy the period is T_busy) |
+--------------+------------------------------------------------------+
| SETTLE       | COLS..65535                                          |
+--------------+------------------------------------------------------+
| DEBOUNCE     | 1..31                                                |
+--------------+------------------------------------------------------+
| STATUS,      | read only: every write refused                       |
| SCAN_COUNT,  |                                                      |
| EVT_DROPS,   |                                                      |
| STATEw       |                                                      |
+--------------+------------------------------------------------------+

A write of 1 to an IRQ_STATUS bit clears it unless the same edge sets it (set wins).
``irq_o`` is registered from the new IRQ_STATUS and IRQ_EN, so it changes at the edge at
which either of them changes: it rises at the edge an enabled bit is set, or at the access edge
of an IRQ_EN write that enables a set bit, and falls at the access edge of the write that
clears or disables the last enabled set bit.

APB timing
----------

As in the supervisor: address decode, write checks, ``pready_o``, ``pslverr_o`` and
``prdata_o`` are registered at the setup edge (``psel_i = 1``, ``penable_i = 0``), so every
access completes in its first access-phase clock; a write is applied at the access edge. The
checks and the read data use the state before the setup edge (so a write whose setup edge is
an apply edge still sees CFG_PENDING = 1). Outside an access phase ``pready_o``,
``pslverr_o`` and ``prdata_o`` are 0. The master follows each setup phase with an access phase
and keeps the address, direction, data and strobes stable through it. An access phase whose
setup edge the block did not take (reset released between the two phases, or at the access
phase's first edge) is answered as in the supervisor: ``pready_o`` with ``pslverr_o`` high and
``prdata_o`` 0 from the first edge taken out of reset in that access phase, nothing changed,
so the access phase lasts two or three clocks and never hangs.

::

   clk_i edge       1 (setup)          2 (access)
   psel_i      ___/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   penable_i   ____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   pready_o    ____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾\_____
   pslverr_o   ____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾\_____ (refused transfers only)
   prdata_o    ____________________X read data   X_____
   write                                         ^ applied here

8. Bad input
============

+--------------------------------------------+--------------------------------------------------+
| condition                                  | behaviour                                        |
+============================================+==================================================+
| unmapped or unaligned address              | ``pslverr_o``, read data 0, nothing changes      |
+--------------------------------------------+--------------------------------------------------+
| write to a read-only register              | ``pslverr_o``, nothing changes                   |
+--------------------------------------------+--------------------------------------------------+
| access phase without a setup edge taken    | ``pslverr_o`` late (APB timing), nothing changes |
+--------------------------------------------+--------------------------------------------------+
| write with ``pstrb_i`` not 1111            | ``pslverr_o``, nothing changes                   |
+--------------------------------------------+--------------------------------------------------+
| nonzero reserved bits (SCAN_PERIOD[31:24], | ``pslverr_o``, nothing changes                   |
| MASK bits of absent lines, ...)            |                                                  |
+--------------------------------------------+--------------------------------------------------+
| SETTLE < COLS, DEBOUNCE = 0 or > 31        | ``pslverr_o``, the shadow keeps its value        |
+--------------------------------------------+--------------------------------------------------+
| CTRL or shadow write while CFG_PENDING = 1 | ``pslverr_o``, nothing changes                   |
+--------------------------------------------+--------------------------------------------------+
| SCAN_PERIOD below T_busy                   | accepted; scans run back to back, T_p = T_busy   |
+--------------------------------------------+--------------------------------------------------+
| configuration written mid-scan             | shadow only; applied at the next scan start      |
|                                            | after a commit                                   |
+--------------------------------------------+--------------------------------------------------+
| FIFO full                                  | beat dropped, DROP and EVT_DROPS, overflow = 1   |
|                                            | on the next beat written; scanning goes on       |
+--------------------------------------------+--------------------------------------------------+
| ``evt_ready_i`` low for a long time        | FIFO fills, later changes are dropped; the       |
|                                            | STATE bits stay exact                            |
+--------------------------------------------+--------------------------------------------------+
| ``sense_i`` changing after a capture edge  | no effect on that scan: the samples are taken    |
|                                            | at the capture edge                              |
+--------------------------------------------+--------------------------------------------------+
| contact bouncing                           | runs shorter than D scans never reported         |
+--------------------------------------------+--------------------------------------------------+
| ``reset_i`` mid-scan                       | rows released at once, FIFO empty, registers     |
|                                            | at reset values, state memory cleared again      |
+--------------------------------------------+--------------------------------------------------+

9. Units
========

All in ``rtl/scanner`` (types in ``bedrock_scanner_pkg``), plus ``bedrock_flop_ram`` in
``rtl/mem``. Clock ``clk_i`` and active-low asynchronous ``rst_ni`` in every unit except the
RAM.

``bedrock_scanner`` (top)
  Reset synchronizer, COLS column synchronizers, the units below.

``bedrock_scanner_seq #(ROWS, COLS)``
  Sequencer. ``shadow_i, shadow_mask_i`` (the shadow set), ``pending_i, init_busy_i, done_i``
  in;
  ``apply_o`` (this edge copies the shadow set), ``running_o`` (active ENABLE),
  ``debounce_o[4:0]`` and ``active_mask_o[N-1:0]`` (active DEBOUNCE and MASK), ``start_o``
  (scan start edge), ``capture_o`` (capture edge), ``stamp_o[15:0]``, ``scan_count_o[15:0]``,
  ``scanning_o``, ``scan_o``, ``scan_oe_o`` (registered). Holds the active set.

``bedrock_scanner_debounce #(ROWS, COLS, SYNC_STAGES)``
  Debouncer. ``sense_sync_i[COLS-1:0], start_i, capture_i, debounce_i[4:0], mask_i[N-1:0],
  stamp_i[15:0]``, FIFO ``fifo_ready_i`` in; ``init_busy_o, done_o`` (last line offered this
  edge), ``state_o[N-1:0]`` (STATE bits), ``fifo_valid_o, fifo_data_o`` (one offer per clock,
  dropped when ``fifo_ready_i`` is low), ``evt_written_o, evt_dropped_o``. Holds the state
  memory (``bedrock_flop_ram``, N words of 6 bits).

``bedrock_scanner_evt_fifo #(WIDTH, DEPTH)``
  Synchronous FIFO on flops: ``wr_valid_i, wr_ready_o, wr_data_i, rd_valid_o, rd_ready_i,
  rd_data_o``; holds DEPTH beats, the output register included; ``wr_ready_o`` low while it
  holds DEPTH beats (a read in the same clock does not make room); ``rd_valid_o`` and
  ``rd_data_o`` registered; a beat written into an empty FIFO is on ``rd_data_o`` after that
  edge.

``bedrock_scanner_regs #(ROWS, COLS)``
  APB4 completer and registers: shadow set, CFG_PENDING, IRQ_STATUS, IRQ_EN, EVT_DROPS,
  ``irq_o`` (registered), STATE and MASK words.

``bedrock_flop_ram #(WIDTH, DEPTH)`` (``rtl/mem``)
  ``clk_i, we_i, waddr_i, wdata_i, raddr_i, rdata_o``: DEPTH words of WIDTH flops, not reset;
  write on ``clk_i`` when ``we_i``; ``rdata_o`` is the word at ``raddr_i`` registered (one
  clock of latency; a read of the word written in the same clock returns the old word).

File list: ``rtl/scanner/scanner.f``.
