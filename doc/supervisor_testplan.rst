=========================================
bedrock-mcu supervisor verification plan
=========================================

How each feature, latency formula and bad-input row of the *bedrock-mcu supervisor (ALE
watch)* specification is checked, by which test, and which cover point shows that it happened.
The reference model and every check are written from that specification; the RTL is read only
for its ports.

.. contents::
   :depth: 2

1. Tests
========

=====================  =======================================================================
test                   what it runs
=====================  =======================================================================
``supervisor_unit``    the block alone (SYNC_STAGES = 2, clk_i 100 MHz) against the clock-by-clock
                       reference model ``supervisor_tb_pkg::supervisor_model``: directed parts
                       (reset values, register access, lock, every fault, window and kick
                       limits, bad run, pulse and commit edge cases, interrupt mask, atomic
                       configuration, short ALE pulses, reset during a request, FAULT_COUNT
                       saturation) then random epochs of configuration, pins, register traffic
                       and resets. Four runs (fixed seeds); the first saturates FAULT_COUNT;
                       the fourth (``+apb_reset=1``) resets the block across transfers only:
                       ``reset_across_transfer_test``, then random epochs with three resets
                       each at random moments of the traffic.
``supervisor_mcu``     ``bedrock_mcu`` (``-f rtl/sim.f``) and the supervisor on its own clock
                       (clk_i 3.000 ns, xtal_clk 3.334 ns: ALE every 33.34 clk_i), ``ale_i`` =
                       ``ale_o``, ``kick_i`` = the P1.0 pad, ``reset_req_o`` ORed into the MCU's
                       RESET; firmware ``tests/cases/sup_kick``, ``sup_early``, ``sup_stop``
                       loaded through prog; the same reference model on the supervisor's pins.
                       Two runs; the first has 100,000 machine cycles of good operation.
``fv_supervisor``      the concurrent-SVA form of the formal properties on the pins, with random
                       ALE, kicks, register traffic (short checking times) and resets. Two runs.
``formal-supervisor``  SymbiYosys (``formal/supervisor.sby``): the same properties proved on the
                       whole block by abc pdr with free pins, reset and APB requester; a cover
                       task reaches each property's trigger.
=====================  =======================================================================

Every run starts from random initial state (``+verilator+rand+reset+2``) with reset asserted at
1 ps; every test has a cycle watchdog. The reference harness ``supervisor_tb_ref`` compares
``reset_req_o``, ``irq_o``, ``pready_o``, ``pslverr_o`` and ``prdata_o`` (reads, and 0 outside an
access) with the model after every clk_i edge, and once 1 ps after each assertion of
``reset_i``. ``apb_tb_checker`` checks the APB4 rules on both sides, with the block's reset as
the harness models it: pready in the first access clock after a setup edge the block took, or,
in an access phase with no answer standing, one clock after the first edge the block takes,
with pslverr and read data 0, and nowhere else. In simulation a pin edge
never meets a rising clk_i edge (pins on even, clock edges on odd ps), so there is no
metastability: the first flop always takes a pin at the first edge after it, and the latency
checks use the specification's bounds without the extra period.

2. Reference model
==================

``supervisor_model.step()`` is one clk_i edge out of reset (the reset is released SYNC_STAGES
edges after ``reset_i`` falls). It keeps its own synchronizer chains and takes (section 4),
the period counter, compare, stall and watchdog hits registered at their edges and decided one
edge later, the four states with the transition table in priority order, the pulse counter,
the bad-run counter, the shadow and active sets with the commit, the lock, CAUSE with write one
to clear (set wins), IRQ_EN, FAULT_COUNT, LAST_PERIOD, and the APB completer (checks and read
data from the state before the setup edge, writes at the access edge; an access phase with no
answer standing, its setup edge in reset, refused late with read data 0). Each edge returns what
happened (takes, hits, decisions and their latency references), from which the cover points
and latency checks are made.

3. Features
===========

+-------------------------------------+------------------------------------------------+------------------------------+
| specification item                  | test (task) and check                          | cover point                  |
+=====================================+================================================+==============================+
| 4: synchronizers, take edge         | every test: model chain against the outputs    | (all fault points)           |
| T = C + S                           |                                                |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 4: pulses shorter than 2 clk_i      | unit ``short_ale_test``: model decides each    | ``cover_stall_fault``        |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: state table, every transition    | unit directed and random; STATUS read back     | ``cover_arm_after_pulse``,   |
|                                     | against the model; formal STATUS property      | ``cover_commit_armed``       |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: period counter, saturation at    | unit ``pulse_and_commit_test`` (70,000 clocks  | \-                           |
| FFFFH                               | without ALE), model compare                    |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: LAST_PERIOD, VALID, whatever     | unit ``faults_test``, ``window_limits_test``;  | \-                           |
| CLK_EN                              | MCU ``good_run`` (floor/ceil of the ratio)     |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: window limits CLK_MIN, CLK_MAX   | unit ``window_limits_test``: limits good, one  | ``cover_clock_fault``        |
|                                     | beyond bad, runs shorter than CLK_FAULTS       |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: bad-run counter, BAD_RUN,        | ``bad_run_test``: 255 bad periods, BAD_RUN     | ``cover_bad_run_max``        |
| saturation                          | FFH; 0 at once after CLK_EN = 0 (back to back) |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: stall, gap of exactly STALL      | unit ``window_limits_test``: STALL - 1 passes, | ``cover_stall_on_take``      |
|                                     | STALL with a take on its last edge is a stall  |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: watchdog unit U, exact limits    | unit ``kick_limits_test``: kicks at OPEN x U,  | ``cover_kick_at_open``,      |
|                                     | TIMEOUT x U - 1 good, OPEN x U - 1 early       | ``cover_kick_before_open``   |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: first kick after arming never    | ``kick_limits_test``, MCU ``sup_early``        | ``cover_first_kick``         |
| early                               |                                                |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: missed kick with a kick on that  | unit ``kick_limits_test``                      | ``cover_miss_on_kick``       |
| edge                                |                                                |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: fault response (request, CAUSE,  | every fault; model compare each clock; unit    | ``cover_*_fault``            |
| count, irq_o, state)                | and MCU directed reads                         |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: request exactly PULSE_LEN clocks | model compare; ``fv_supervisor``               | ``cover_pulse_end_wait``     |
|                                     | ``pulse_ends_after_length``                    |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: re-arm only after the pulse,     | ``pulse_and_commit_test`` (take at D + PL      | ``cover_take_at_pulse_end``, |
| take on the last pulse edge does    | does not arm, the next take arms); formal      | ``cover_arm_after_pulse``    |
| not arm                             |                                                |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: shadow set, commit, CFG_PENDING  | unit ``register_access``, ``atomic_test``      | ``cover_commit_armed``       |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: commit while armed restarts      | unit ``atomic_test`` (STATUS WAIT_ALE)         | ``cover_commit_armed``       |
| checks                              |                                                |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: commit during PULSE (old length) | unit ``pulse_and_commit_test``                 | ``cover_commit_in_pulse``    |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: pulse end with                   | unit ``pulse_and_commit_test``                 | ``cover_pulse_end_disabled`` |
| ENABLE = 0 -> DISABLED              |                                                |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 5: lock, refused writes, CAUSE      | unit ``lock_test``; random LOCK, then reset    | ``cover_refuse_locked``,     |
| writable                            |                                                | ``cover_cause_write_locked`` |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: every register, reset values     | unit ``reset_values`` (table values, not the   | \-                           |
|                                     | model), after every ``reset_block``            |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: write checks of each register    | unit ``register_access`` (each limit, reserved | ``cover_refuse_range``,      |
|                                     | bits, all 15 partial strobe patterns)          | ``cover_refuse_reserved``,   |
|                                     |                                                | ``cover_refuse_strb``        |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: read-only registers              | unit ``register_access``                       | ``cover_refuse_read_only``   |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: unmapped and unaligned addresses | unit ``register_access`` (200 addresses, dump  | ``cover_refuse_unmapped``    |
|                                     | before and after unchanged)                    |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: CAUSE W1C, set wins              | unit ``pulse_and_commit_test`` (clear timed on | ``cover_set_wins``           |
|                                     | the decision edge), ``irq_mask_test``          |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: IRQ_EN at once, irq_o from flops | unit ``irq_mask_test`` (all 16 masks)          | ``cover_irq``                |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: FAULT_COUNT saturation           | unit ``saturation_test`` (65,536 faults)       | ``cover_count_saturated``    |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: APB timing, zero wait, back to   | every transfer (``apb_tb_checker``);           | ``cover_back_to_back``       |
| back                                | ``register_access`` write then read at once    |                              |
+-------------------------------------+------------------------------------------------+------------------------------+
| 7: APB timing, access phase without | unit ``reset_across_transfer_test`` (run 4):   | ``cover_late_between``,      |
| a setup edge taken: pready late     | reset released between the phases (2 access    | ``cover_late_at_access``,    |
| with pslverr, read data 0, nothing  | clocks), at the first access edge (3), held    | ``cover_late_held``,         |
| changed                             | through the transfer, asserted in the access   | ``cover_late_in_access``     |
|                                     | phase after the setup edge; a read, a          | (``apb_tb_checker``);        |
|                                     | configuration write, a CAUSE clear, a CTRL     | ``cover_late_read``,         |
|                                     | write with LOCK; every register at its reset   | ``cover_late_write``,        |
|                                     | value afterwards, not locked; random resets    | ``cover_late_w1c``,          |
|                                     | in the traffic (run 4)                         | ``cover_late_lock``          |
+-------------------------------------+------------------------------------------------+------------------------------+
| 3: reset asserts at once            | unit ``reset_in_request_test``; the harness    | \-                           |
|                                     | compare 1 ps after each ``reset_i`` rise       |                              |
+-------------------------------------+------------------------------------------------+------------------------------+

4. Latency formulas
===================

Checked for every fault decided in every run: the decision edge D of the model must be the
formula's, from the capture edge C of the pin edge the table names (clock: the ALE rise ending
the CLK_FAULTS-th bad period; stall: the last ALE rise taken; early: the kick's rise; missed:
the last good kick or the arming take), and the time L from that pin edge to D must lie in the
table's bounds (``supervisor_tb_ref.latency_check``); since the model's outputs are compared
with the block's every clock, the block's D is the formula's. Printed by every run as
``<cause> fault latency: N faults, L - <time> min A max B clk_i from the pin edge, formula
S+1 < L - <time> <= S+2``.

==============  ================================  =============================================
fault           formula (S = 2)                   measured (unit, 3 runs / MCU, 2 runs)
==============  ================================  =============================================
clock           S + 1 < L <= S + 2                3.000 .. 4.000 / 3.032 .. 3.828
stall           STALL + S + 1 < L <= + S + 2      3.001 .. 4.000 above STALL / 3.644 .. 3.884
early kick      S + 1 < L <= S + 2                3.003 .. 4.000 / 3.672 .. 3.732
missed kick     TIMEOUT x U + S + 1 < L <= + 2    3.001 .. 4.000 above TIMEOUT x U / 3.212 ..
                                                  3.272
==============  ================================  =============================================

"Never false": ``supervisor_mcu`` runs 100,000 machine cycles of good operation (ALE 33.34 clk_i
in a window 31..36, kicks every 94 machine cycles = 3,134 clk_i in 2,000..4,500) with no
request, no cause and FAULT_COUNT unchanged, LAST_PERIOD always 33 or 34; in about 33 s of
simulation. The unit test's ``faults_test`` and ``atomic_test`` have quiet stretches with
good ALE and kicks; the model's compare catches any false request in every run.

5. Bad input
============

=============================================  =================================================
specification row                              test (task)
=============================================  =================================================
unmapped or unaligned address                  unit ``register_access``; random traffic
write to STATUS, FAULT_COUNT, LAST_PERIOD      unit ``register_access``, ``lock_test``
write with pstrb not 1111                      unit ``register_access`` (every pattern), random
nonzero reserved bits                          unit ``register_access``; random
out-of-range value                             unit ``register_access`` (every limit); random
configuration, CTRL or IRQ_EN write, locked    unit ``lock_test``; random epochs with LOCK
ALE absent after a reset request               unit ``faults_test`` (20,000 clocks in
                                               WAIT_ALE); MCU ``expect_no_loop`` after each of
                                               the six requests (13,500 clk_i, no ALE, no
                                               request)
ALE stopped while armed                        unit ``faults_test``; MCU HOLD and RESET
ALE pulses shorter than 2 clk_i                unit ``short_ale_test``; random ALE high times
                                               of 0.4 .. 2 clk_i
kick bouncing                                  unit ``kick_limits_test`` (second rise early);
                                               random bounces
kick line stuck                                unit ``faults_test`` (missed kick); MCU
                                               ``sup_stop``
faults at the same edge                        unit ``pulse_and_commit_test`` (stall and
                                               missed together, one count); ``cover_multi_cause``
commit at a fault's decision edge              unit ``pulse_and_commit_test`` (timed commit);
                                               ``cover_commit_at_fault``
commit while armed                             unit ``atomic_test``; random
reset_i during a request                       unit ``reset_in_request_test``; random resets
ENABLE = 1 with every check disabled           unit ``pulse_and_commit_test`` (70,000 clocks)
access phase without a setup edge taken        unit ``reset_across_transfer_test`` (four ways,
                                               four kinds, twice); random resets in the
                                               traffic (run 4)
=============================================  =================================================

6. With the MCU
===============

=========================================  ==================================================
scenario                                   check
=========================================  ==================================================
kicks in the window (``sup_kick``)         100,000 machine cycles, no request (run 1), and
                                           2,000 .. 10,000 between the fault scenarios
kicks stop (``sup_stop``)                  missed kick, CAUSE, irq_o, no reset loop
kick too early (``sup_early``)             early kick, CAUSE, no reset loop
ALE stopped by cfg HOLD                    stall, no reset loop, re-armed after RUN
ALE stopped by RESET                       stall, the MCU stays held, no reset loop
xtal_clk 3% slow (inside the window)       5,000 machine cycles, no request
xtal_clk 15% slow, 15% fast                clock fault after CLK_FAULTS periods, no loop
=========================================  ==================================================

The HOLD and RESET are given while P1.0 is high, because both set the port latches: a kick rise
from them would be a kick like any other.

7. Formal and its simulation
============================

``formal/fv_supervisor.sv`` builds a pin-level reference of the states from the block's own
reset release (S edges), its own ALE synchronizer and takes, the accepted CTRL writes (commits)
seen at the APB port, and the request's rise and fall. Proved (abc pdr, one clock):

* a request rises only from ARMED, not in the first armed clock, with an ALE take seen since
  the last commit or pulse end, and with a check enabled (reset request only after a detected
  fault, never again before ALE);
* a pulse lasts at least PULSE_LEN_MIN clocks;
* STATUS.STATE reads the reference state.

``tb/fv_supervisor`` has the same properties as concurrent SVA (``|->``, ``|=>``, ``$past``)
and, there, the exact pulse length (the active PULSE_LEN before the decision edge); cover
properties ``cover_request``, ``cover_pulse_end_wait``, ``cover_pulse_end_disabled``,
``cover_take_at_pulse_end``, ``cover_rearm``, ``cover_status_in_pulse``.

8. Mutants
==========

``tests/mutants/supervisor.tsv``: ten one-line faults over ``rtl/supervisor/*.sv`` (five control,
five datapath), drawn once with ``tests/mutants/draw.sh``'s seeded shuf; each run against
``supervisor_unit``. Nine are killed; S03 (the unreachable default arm of the state case) is
proved equivalent by ``tests/mutants/eqy/supervisor_S03.eqy``; no waiver.
