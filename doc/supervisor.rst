==================================
bedrock-mcu supervisor (ALE watch)
==================================

``bedrock_supervisor`` watches a bedrock-mcu from its own reference clock, asynchronous to the
MCU's ``xtal_clk``. It measures the period of ALE, notices when ALE stops, and runs a windowed
watchdog on a firmware-driven kick line. On a fault it raises a reset request for a configured
number of clocks, records the cause and interrupts. After a reset request it waits for ALE to
come back before it checks again, so an MCU held after RESET (no ALE until a cfg RUN) is not
reset over and over.

.. contents::
   :depth: 2

1. Block diagram
================

::

   ale_i  --[sync]--> rise detect --+--> period counter --> window compare ---+
                                    |                   --> stall compare ----+
   kick_i --[sync]--> rise detect --+--> watchdog counters -> early / missed -+
                                                                              v
   reset_i --[reset sync]--> rst_ni                       control FSM (DISABLED, WAIT_ALE,
                                                          ARMED, PULSE), pulse counter
                                                                  |         |
   APB4 <--> register file: shadow set, active set, lock,   <-----+         +--> reset_req_o
             cause, irq enable, fault counter, last period  ------------------> irq_o

Three units: the monitor (synchronized inputs, counters, one-clock hit flags), the control FSM
(fault decision, pulse, re-arm) and the register file (APB, configuration, status). Every
output pin is a flop output.

2. Parameters
=============

===========  =======  =======================  ============================================
parameter    default  legal (checked at elab)  meaning
===========  =======  =======================  ============================================
SYNC_STAGES  2        2..4                     flops in each bit synchronizer and in the
                                               reset synchronizer (called S below)
===========  =======  =======================  ============================================

All counters and time fields are 16 bits wide.

3. Ports
========

==============  ===  =====  =======  =======================================================
port            dir  width  domain   meaning
==============  ===  =====  =======  =======================================================
clk_i           in   1      \-       reference clock
reset_i         in   1      async    reset, active high; asserts at once, releases after S
                                     clk_i edges (``bedrock_reset_sync``)
ale_i           in   1      async    the MCU's ``ale_o``
kick_i          in   1      async    kick line driven by firmware (for example a port pin)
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
reset_req_o     out  1      clk_i    reset request to the MCU's RESET pin, active high
irq_o           out  1      clk_i    interrupt, level: any CAUSE bit set whose IRQ_EN bit is 1
==============  ===  =====  =======  =======================================================

``reset_req_o`` must not drive this block's own ``reset_i``: the supervisor would forget the
cause and its lock with every request.

4. Inputs and timing notation
=============================

``ale_i`` and ``kick_i`` each enter a ``bedrock_sync_bit`` (reset value 0). Only rising edges
are used. The block counts in clk_i edges:

* the *capture edge* C of a pin transition is the first clk_i rising edge at which the first
  synchronizer flop takes the new level: the first edge after the transition, or one edge later
  when the transition falls into that flop's setup/hold window (metastability resolved to the
  old level);
* the *take edge* of a rising edge is T = C + S: just before T the synchronizer output is 1,
  and just before T - 1 it was 0. All counting starts and stops at take edges.

"In state X at an edge" always means the state just before that edge; so does every register
value read by a rule below, unless it says "new".

A level must last at least 2 clk_i periods to be seen for sure; a shorter high or low time may
be missed. For ALE (high 6 of 30 ``xtal_clk``) this means ``f_xtal <= 3 f_clk``. Kick pulses
must be high and low for at least 2 clk_i periods each.

*Elapsed count*: for a reference take edge R, the edge R + c has elapsed count c. The ALE
*period* P of two consecutive takes at T1 and T2 is T2 - T1. Without metastability P is
floor or ceil of ``T_ale / T_clk``; a first flop resolving late at either end can move it by
one more.

5. Operation
============

States
------

============  =================================================================================
state         what happens
============  =================================================================================
DISABLED      nothing is checked; ``reset_req_o`` low. State after reset (CTRL.ENABLE = 0)
WAIT_ALE      nothing is checked; the first ALE take arms the checks (state ARMED). Entered when
              ENABLE is committed to 1, after every pulse, and on every commit while armed
ARMED         the three checks run; the take that armed them is the reference of all three
PULSE         ``reset_req_o`` high for PULSE_LEN clocks; nothing is checked; then WAIT_ALE
              (ENABLE = 1) or DISABLED (ENABLE = 0)
============  =================================================================================

::

   DISABLED --commit, EN=1--> WAIT_ALE --ALE take--> ARMED --fault--> PULSE
   WAIT_ALE, ARMED --commit, EN=0--> DISABLED
   ARMED --commit, EN=1--> WAIT_ALE
   PULSE --PULSE_LEN clocks--> WAIT_ALE (EN=1) or DISABLED (EN=0)

Transitions at an edge, in priority order (values before the edge unless marked "new"):

=========  =========================================  =========================================
state      condition                                  next state
=========  =========================================  =========================================
DISABLED   commit with new ENABLE = 1                 WAIT_ALE
WAIT_ALE   commit with new ENABLE = 0                 DISABLED
WAIT_ALE   commit with new ENABLE = 1                 WAIT_ALE (an ALE take at this edge does
                                                      not arm)
WAIT_ALE   ALE take                                   ARMED (this edge is the *arming take*)
ARMED      fault (below)                              PULSE (a commit at the same edge is still
                                                      applied, but the fault is not lost)
ARMED      commit                                     WAIT_ALE (new ENABLE = 1) or DISABLED
PULSE      pulse counter = 1                          WAIT_ALE if ENABLE as it stands after
                                                      this edge is 1, else DISABLED
=========  =========================================  =========================================

A *commit* is the access edge of an accepted CTRL write (section 7).

Clock check (ALE period window)
-------------------------------

A 16-bit period counter restarts at every ALE take (in every state) and saturates at FFFFH:
just before the edge with elapsed count c since the last take it holds c (FFFFH from
c = 65535 on). At every ALE take
while ARMED, except the arming take, the period P (the counter's value, saturated) is:

* stored in LAST_PERIOD (with VALID set), whatever CLK_EN is;
* *bad* if ``P < CLK_MIN`` or ``P > CLK_MAX``, else *good*.

With CLK_EN = 1 a good period clears the bad-run counter (STATUS.BAD_RUN) and a bad one adds one;
a *clock fault* is raised when a bad period makes the run reach CLK_FAULTS consecutive bad
periods. The bad-run counter is cleared by the arming take and stays 0 while CLK_EN = 0. The
compare is registered at the take edge and decided one edge later::

   edge       T (take)                 T+1
   counter    P -> restarts at 1
   compare    below/above registered
   decision                            bad run + 1 >= CLK_FAULTS -> fault, reset_req_o rises

Stall check
-----------

With STALL_EN = 1, a *stall* is raised when the period counter reads at least STALL at an edge
while ARMED, that is when no ALE take follows the last one (or the arming take) within
STALL - 1 edges. A gap of exactly STALL clocks is a stall even if a take falls on its last edge.
The hit is registered at that edge and decided one edge later.

Watchdog (kick window)
----------------------

Kicks are rising edges of ``kick_i``. The watchdog time unit is ``U = WDT_PRESCALE + 1`` clk_i
periods. The reference R is the arming take, then every kick take while ARMED; kick takes in
the other states (the arming edge included) are ignored. With c the elapsed count of a kick
take since R:

+-----------------------+--------------------------------------------------------------------+
| kick take at c        | result (WDT_EN = 1)                                                |
+=======================+====================================================================+
| c < WDT_OPEN x U      | *early kick* fault, except for the first kick after the arming     |
|                       | take, which is never early                                         |
+-----------------------+--------------------------------------------------------------------+
| | WDT_OPEN x U <= c   | good kick; the kick becomes the new reference                      |
| | c < WDT_TIMEOUT x U |                                                                    |
+-----------------------+--------------------------------------------------------------------+
| none before c =       | *missed kick* fault at c = WDT_TIMEOUT x U, even if a kick is      |
| WDT_TIMEOUT x U       | taken at that very edge                                            |
+-----------------------+--------------------------------------------------------------------+

::

   elapsed c    0 (R)              OPEN x U                     TIMEOUT x U
                |<----- early ----->|<------- good window ------->|
   a kick here: early-kick fault     new reference                 missed kick at this edge

Inside, the watchdog keeps a prescaler counting U clocks and two 16-bit down-counters of
elapsed units for the open and timeout limits, so that at elapsed count c the elapsed units are
exactly ``floor(c / U)`` and both limits are exact in clocks. The hits are registered at the
kick take (early) or at the edge R + WDT_TIMEOUT x U (missed) and decided one edge later. With
WDT_EN = 0 the counters run but raise nothing.

Fault response
--------------

At the decision edge D of a fault (state ARMED before D):

* ``reset_req_o`` rises; it falls at edge D + PULSE_LEN, so it is high for exactly PULSE_LEN
  clk_i periods. The length is the active PULSE_LEN before D;
* every cause decided at D sets its CAUSE bit (several at once if they coincide); CAUSE bits
  are sticky until written 1 or reset;
* FAULT_COUNT adds one (one per decision edge, saturating at FFFFH);
* ``irq_o`` follows from the new CAUSE and IRQ_EN at the same edge D;
* the state becomes PULSE; hits still in flight are dropped.

After PULSE the supervisor waits in WAIT_ALE. An ALE take at the last pulse edge (D + PULSE_LEN)
or earlier does not re-arm; the first take after it does. When the request resets the MCU, the
MCU comes up held and makes no ALE until a cfg RUN, so the supervisor stays in WAIT_ALE
without a further request; it re-arms at the first ALE after RUN, and the first watchdog
window after re-arming has no early part.

::

   clk_i edge    D-1      D        D+1   ...   D+PULSE_LEN   ...     T (first ALE take)
   hit flag      __/‾‾‾‾‾‾\______________________________________________
   state         ARMED    | PULSE ......................| WAIT_ALE ....| ARMED
   reset_req_o   _________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\________________________
   CAUSE bit     _________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ (sticky)
   irq_o         _________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾ (if enabled)
   FAULT_COUNT   n        | n+1

Configuration: shadow set and commit
------------------------------------

The configuration registers (CLK_WINDOW, CLK_FAULTS, STALL, WDT_WINDOW, WDT_PRESCALE,
PULSE_LEN) are a *shadow set*: a write changes only the shadow and sets STATUS.CFG_PENDING. An
accepted write to CTRL is the *commit*: at its access edge the whole shadow set is copied to
the *active set* that the checks use, the CTRL fields (enables) take their new values, and
CFG_PENDING clears. A commit while WAIT_ALE or ARMED restarts every check from the next ALE
take (state WAIT_ALE), so no check ever runs with a mix of old and new values. A commit during
PULSE changes the active set, and the pulse runs to the end of the length it started with.
Every accepted CTRL write commits, even with the shadow set unchanged. Reading a configuration
register returns its shadow value.

Lock
----

Writing CTRL with LOCK = 1 commits and sets the lock in the same write. From then on every
write to CTRL, IRQ_EN or a configuration register answers ``pslverr_o`` and changes nothing,
until ``reset_i``. CAUSE stays writable (write one to clear). LOCK cannot be cleared by a write.

6. Detection latencies
======================

C is the capture edge of the named pin transition, S = SYNC_STAGES, U = WDT_PRESCALE + 1. D is
the edge at which ``reset_req_o`` rises and the CAUSE bit sets. In time from the pin edge, add
between 0 and 1 clk_i period for the capture (C is within one period of the pin edge), and one
more period if the first flop resolves late.

=============  =============================================  ================================
fault          decision edge D                                from the pin edge, clk_i periods
=============  =============================================  ================================
clock          C + S + 1, C of the ALE rise that ends the     S + 1 < L <= S + 2 (+1)
               CLK_FAULTS-th consecutive bad period
stall          C + S + STALL + 1, C of the last ALE rise      STALL + S + 1 < L <= STALL + S + 2
               taken (or of the arming take)                  (+1), from that last ALE rise
early kick     C + S + 1, C of the early kick's rise          S + 1 < L <= S + 2 (+1)
missed kick    R + WDT_TIMEOUT x U + 1, R = C + S of the      TIMEOUT x U + S + 1 < L <=
               last good kick (or of the arming take)         TIMEOUT x U + S + 2 (+1), from
                                                              that kick's rise
=============  =============================================  ================================

A clock that goes bad is reported after CLK_FAULTS bad periods: from the first ALE rise of the
first bad period, the sum of those CLK_FAULTS periods plus the clock latency above. A clock
that stops altogether is a stall, not a clock fault.

Never false: with ALE periods P inside [CLK_MIN, CLK_MAX] and below STALL, and kicks whose take
spacing c stays inside [WDT_OPEN x U, WDT_TIMEOUT x U), no fault is ever raised. Allow one clock
of quantization and one of metastability at each end when choosing limits from times.

Example: clk_i and xtal_clk both at 300 MHz give ALE periods of 30 clk_i; quantization and
metastability put the measured period within [29, 31] at exactly 30, and within
``[floor(r) - 1, ceil(r) + 1]`` for a true ratio r. CLK_WINDOW = [28, 32] and CLK_FAULTS = 4
never report a clock with r in 29..31 and always report one with r >= 34 or r <= 26 (13% off)
after 4 periods; STALL = 64 reports a stopped ALE at most 64 + S + 2 clocks after its last rise.

7. Registers
============

APB4 completer, 32-bit, registers at byte offsets below, ``paddr_i[1:0] = 0``. Reset values
in hexadecimal. Access: RW read/write, RO read only, W1C write one to clear, S shadow
(section 5, commit). Reserved bits read 0.

=======  ============  ======  =======================================================  ========
offset   register      access  fields                                                   reset
=======  ============  ======  =======================================================  ========
00H      CTRL          RW      [0] ENABLE, [1] CLK_EN, [2] STALL_EN, [3] WDT_EN,        00000000
                               [8] LOCK (write 1 sets; 0 leaves it); a write commits
04H      STATUS        RO      [1:0] STATE (0 DISABLED, 1 WAIT_ALE, 2 ARMED,            00000000
                               3 PULSE), [2] CFG_PENDING, [15:8] BAD_RUN
08H      CAUSE         W1C     [0] CLOCK, [1] STALL, [2] EARLY_KICK, [3] MISSED_KICK    00000000
0CH      IRQ_EN        RW      [3:0] one enable per CAUSE bit                           00000000
10H      FAULT_COUNT   RO      [15:0] faults decided since reset, saturating            00000000
14H      LAST_PERIOD   RO      [15:0] PERIOD (last measured ALE period, clk_i),         00000000
                               [16] VALID (a period has been measured since reset)
20H      CLK_WINDOW    RW, S   [15:0] CLK_MIN, [31:16] CLK_MAX                          FFFF0000
24H      CLK_FAULTS    RW, S   [7:0] consecutive bad periods for a clock fault          00000004
28H      STALL         RW, S   [15:0] stall time, clk_i periods                         0000FFFF
2CH      WDT_WINDOW    RW, S   [15:0] WDT_OPEN, [31:16] WDT_TIMEOUT (units of U)        FFFF0000
30H      WDT_PRESCALE  RW, S   [15:0] U - 1                                             0000FFFF
34H      PULSE_LEN     RW, S   [15:0] reset request length, clk_i periods               00000100
=======  ============  ======  =======================================================  ========

Every other offset is unmapped. CTRL reads back the active enables and LOCK. STATUS.BAD_RUN
is the bad-run counter (0 when CLK_EN = 0); it saturates at FFH. The defaults accept every
period, time out a stall after 65535 clocks and a kick after FFFFH x 10000H clocks, and have
no early part.

Write checks (a failed check refuses the write: ``pslverr_o``, nothing changes):

+--------------+---------------------------------------------------------------------+
| register     | accepted values                                                     |
+==============+=====================================================================+
| any write    | ``pstrb_i = 1111``; reserved bits 0; not locked (CAUSE excepted)    |
+--------------+---------------------------------------------------------------------+
| CLK_WINDOW   | CLK_MIN <= CLK_MAX                                                  |
+--------------+---------------------------------------------------------------------+
| CLK_FAULTS   | 1..255                                                              |
+--------------+---------------------------------------------------------------------+
| STALL        | 1..65535                                                            |
+--------------+---------------------------------------------------------------------+
| WDT_WINDOW   | WDT_TIMEOUT >= 1 and WDT_OPEN < WDT_TIMEOUT                         |
+--------------+---------------------------------------------------------------------+
| WDT_PRESCALE | any                                                                 |
+--------------+---------------------------------------------------------------------+
| PULSE_LEN    | 8..65535 (8 clears the synchronizers of any ALE edge that raced the |
|              | request before the re-arm wait begins)                              |
+--------------+---------------------------------------------------------------------+
| STATUS,      | read only: every write refused                                      |
| FAULT_COUNT, |                                                                     |
| LAST_PERIOD  |                                                                     |
+--------------+---------------------------------------------------------------------+

A write of 1 to a CAUSE bit clears it unless the same edge sets it (set wins). A CAUSE
write of 0 bits changes nothing and is accepted. IRQ_EN takes effect at once (not shadowed).

APB timing
----------

The block decodes the address, checks the write and registers ``pready_o``, ``pslverr_o``
and ``prdata_o`` at the setup edge (``psel_i = 1``, ``penable_i = 0``), so the access phase
completes in its first clock. A write is applied at the access edge (``psel_i``,
``penable_i`` and ``pready_o`` high). A read returns the register as it stood before the setup
edge. Reads have no side effects. Outside an access phase ``pready_o``, ``pslverr_o`` and
``prdata_o`` are 0. The master must follow a setup phase with an access phase and hold
``paddr_i``, ``pwrite_i``, ``pwdata_i`` and ``pstrb_i`` stable through it (APB4). An access
phase whose setup edge the block did not take (its reset was released between the two
phases, or at the access phase's first edge) gets ``pready_o`` with ``pslverr_o`` high and
``prdata_o`` 0 from the first edge the block takes out of reset in that access phase, and
changes nothing: the access phase then lasts two clocks (reset released between the phases)
or three (released at its first edge), and no requester waits for ``pready_o`` forever.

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

=============================================  ==============================================
condition                                      behaviour
=============================================  ==============================================
unmapped or unaligned address                  ``pslverr_o``, read data 0, nothing changes
write to STATUS, FAULT_COUNT, LAST_PERIOD      ``pslverr_o``, nothing changes
write with ``pstrb_i`` not 1111                ``pslverr_o``, nothing changes
nonzero reserved bits in a write               ``pslverr_o``, nothing changes
out-of-range value (table above)               ``pslverr_o``, the shadow keeps its value
configuration, CTRL or IRQ_EN write, locked    ``pslverr_o``, nothing changes
access phase without a setup edge taken        ``pslverr_o`` late (APB timing), nothing changes
ALE absent after a reset request (MCU held)    waits in WAIT_ALE without limit, no request
ALE stopped while armed                        stall fault (clock check sees no period)
ALE pulses shorter than 2 clk_i                may be missed: the period seen is longer (a
                                               clock fault if outside the window) or a stall
kick bouncing (several rises)                  each rise is a kick: the second one in the
                                               closed part of the window is an early kick
kick line stuck high or low                    no rises: missed kick
faults at the same edge                        all their CAUSE bits set, one request, one
                                               FAULT_COUNT step
commit at a fault's decision edge              fault taken (request, cause, count); the new
                                               configuration is active afterwards
commit while armed                             checks restart from the next ALE take
``reset_i`` during a request                   ``reset_req_o`` drops at once; the block comes
                                               up DISABLED, unlocked, with reset values
ENABLE = 1 with every check disabled           arms and never faults
=============================================  ==============================================

9. Units
========

All in ``rtl/supervisor``, types in ``bedrock_supervisor_pkg``. Clock ``clk_i``, reset
``rst_ni`` (active low, asynchronous) in every unit.

``bedrock_supervisor`` (top)
  Reset synchronizer, the two bit synchronizers and the three units below.

``bedrock_supervisor_monitor``
  ``ale_sync_i, kick_sync_i, cfg_i (sup_cfg_t, active set), armed_i, arm_i`` in;
  ``ale_take_o`` (combinational rise of the synchronized ALE), ``meas_o, below_o, above_o,
  period_o[15:0]`` (registered at a take while armed), ``stall_hit_o, early_hit_o,
  miss_hit_o`` (registered, gated by ``armed_i`` and the check enables), ``period_valid_o``.

``bedrock_supervisor_ctrl``
  ``cfg_i, commit_i, commit_enable_i, commit_clk_en_i, ale_take_i`` and the monitor's flags
  in; ``state_o,
  armed_o, arm_o, fault_o, fault_cause_o[3:0]`` (combinational decision of this edge),
  ``bad_run_o[7:0]``, ``reset_req_o`` (registered).

``bedrock_supervisor_regs``
  APB4 completer and registers. Drives ``cfg_o`` (active set), ``commit_o``,
  ``commit_enable_o`` and ``commit_clk_en_o`` (the access-edge commit and the ENABLE and
  CLK_EN it writes); takes ``state_i,
  bad_run_i, fault_i, fault_cause_i, period_i, period_valid_i``; drives ``irq_o`` and the APB
  outputs (registered).

File list: ``rtl/supervisor/supervisor.f``.
