======================================
bedrock-exp8243 verification test plan
======================================

How each feature, limit and bad-input row of the *bedrock-exp8243 port expander*
specification is checked, by which test and which cover point shows that it happened. The
reference model and every check are written from that specification; the RTL is read only
for its ports.

.. contents::
   :depth: 2

1. Tests
========

=====================  ======================================================================
test                   what it runs
=====================  ======================================================================
``exp8243_unit``       the block alone, five parameter sets in one run: the defaults
                       (N = 2, W = 8, D = 15), N = 3, N = 4 with W = 10 and D = 12, W = D = 4,
                       W = 2 with D = 6. Each has its own clk_i, an MCU-side BFM, the bus
                       lines with pull-ups, port pads whose outside levels change at random
                       moments, and the pin-level checker. Six runs (fixed seeds): clk_i at
                       the slowest and the fastest period inside each set's limits, equal
                       clocks (or the band's middle), random periods in the band, and two
                       other xtal_clk periods.
``exp8243_mcu``        ``bedrock_mcu`` with the real expander on P23:P20 and PROG (CS low),
                       firmware ``tests/cases/exp8243_ops`` and ``exp8243_loop`` loaded
                       through prog and compared with the MCU's reference model; P4..P7
                       against the expander's model; the protocol monitor at the MCU's
                       timing. Six runs at the slowest limit, equal clocks, the fastest limit
                       and random; two expected-failure runs outside the band.
``fv_exp8243``         the control properties of the formal harness as concurrent SVA bound
                       to two instances (defaults; N = 3, W = D = 4) under random PROG runs,
                       CS, bus and pin changes and resets; two seeds.
``formal-exp8243``     SymbiYosys: the same properties proved (abc pdr) for the defaults and
                       for N = 3, W = D = 4, and a cover task.
mutants                ``tests/mutants/exp8243.tsv``: ten one-line faults, each with its test;
                       nine killed, E02 proved equivalent by eqy.
=====================  ======================================================================

Runs exit through ``TEST PASSED checks=N`` or ``TEST FAILED <reason>``; every test has a
clock or time watchdog. Random initial state (``+verilator+rand+reset+2``) in every run.

2. Reference model and checks
=============================

The model (``tb/exp8243_common/exp8243_tb_pkg.sv``) is stepped at every clk_i rising edge
with the pins as they stood before it: synchronizer chains of N flops with the stated reset
values, the reset released after N edges, the sequence of the protocol section edge by edge
(F + 1, F + k, F + W, F + D, R + 1, CS from F + 2), the ports' latch and direction, the status
with set winning over clear. Testbench pin changes fall on odd and clock edges on even
picoseconds (in the MCU test the expander's edges sit an odd number of picoseconds from
xtal_clk's), so the model knows exactly which edge takes each change.

+-------------------------------------------------+--------------------------------------------+
| check                                           | where                                      |
+=================================================+============================================+
| every output (bus_o, bus_oe_o, p4..p7 value     | checker, every clk_i falling edge and 1 ps |
| and drive, short_prog_o) equals the model       | after each RESET rise                      |
+-------------------------------------------------+--------------------------------------------+
| drive window from the pins alone: start only    | checker, every falling edge with bus_oe_o  |
| after PROG and CS were taken low at the D edges | high                                       |
| before the last N, end within (N + 1) T of      |                                            |
| PROG or CS rising                               |                                            |
+-------------------------------------------------+--------------------------------------------+
| no contention: the MCU side and the expander    | bus model, every drive change              |
| never drive one line at once                    |                                            |
+-------------------------------------------------+--------------------------------------------+
| read at the MCU's sample: driven, equal to the  | unit BFM (legal accesses); MCU test        |
| model's drive and to the pins where they stood  | protocol monitor at the +29 X edge         |
| still around the capture                        |                                            |
+-------------------------------------------------+--------------------------------------------+
| the port the MCU expects after each access      | unit test (own bookkeeping of accesses);   |
| (latch, output or input)                        | MCU test 20 X after each rise              |
+-------------------------------------------------+--------------------------------------------+
| MCU events, pins, instruction starts and cycle  | MCU reference checker (MCU test)           |
| counts; exp_data_i at C2 S18                    |                                            |
+-------------------------------------------------+--------------------------------------------+

3. Features
===========

+------------------------------------------------+------------------+---------------------------+
| specification                                  | test             | cover point (checker      |
|                                                |                  | unless noted)             |
+================================================+==================+===========================+
| read: command at the fall, port made an input  | unit, mcu, fv,   | ``cov_read_p4`` ..        |
| at F + W, drive of the synchronized pins from  | formal           | ``cov_read_p7``,          |
| F + D until R + 1                              |                  | ``cov_drive_start``       |
+------------------------------------------------+------------------+---------------------------+
| write, OR, AND: data at S_R, latch and output  | unit, mcu, fv,   | ``cov_write_pN``,         |
| at R + 1; OR and AND act on the latch, also of | formal           | ``cov_or_pN``,            |
| an input port                                  |                  | ``cov_and_pN``            |
|                                                |                  | (N = 4..7)                |
+------------------------------------------------+------------------+---------------------------+
| direction change each way, per port            | unit, mcu, fv,   | ``cov_to_output_pN``,     |
|                                                | formal           | ``cov_to_input_pN``       |
+------------------------------------------------+------------------+---------------------------+
| read with W <= n < D: input, never driven      | unit             | ``cov_read_no_drive``     |
+------------------------------------------------+------------------+---------------------------+
| one port change per pulse, only the addressed  | unit, fv, formal | \-                        |
| port; four drive enables equal                 |                  |                           |
+------------------------------------------------+------------------+---------------------------+
| status set at R + 1 of a short selected pulse, | unit, fv, formal | ``cov_short``,            |
| cleared by the synchronized clear, set wins    |                  | ``cov_short_cleared``,    |
|                                                |                  | ``cov_set_wins``          |
+------------------------------------------------+------------------+---------------------------+
| reset state at once; reset in a sequence       | unit, fv         | ``cov_reset_in_sequence`` |
+------------------------------------------------+------------------+---------------------------+
| PROG low when reset releases: ignored until    | unit             | ``cov_release_prog_low``  |
| seen high                                      |                  |                           |
+------------------------------------------------+------------------+---------------------------+
| every MOVD, ANLD, ORLD on P4..P7 through the   | mcu              | ratio covers below        |
| MCU, pins changed between reads                |                  |                           |
+------------------------------------------------+------------------+---------------------------+

4. Limits
=========

+------------------------------------------+-------------------------+-----------------------------+
| limit                                    | test                    | cover point                 |
+==========================================+=========================+=============================+
| slowest clk_i, r > max((N + D + 1) / 29, | unit run 1 and 6 (each  | ``cov_ratio_slow_read``,    |
| (N + 2) / 9): at the limit every access  | set), mcu runs 1, 2     | ``cov_ratio_slow_update``   |
| at the MCU's timing works                |                         | (unit env, mcu tb)          |
+------------------------------------------+-------------------------+-----------------------------+
| fastest clk_i, r <= (N + D - 1) / 10     | unit run 2, mcu runs    | ``cov_ratio_fast_read``,    |
|                                          | 4, 5                    | ``cov_ratio_fast_update``   |
+------------------------------------------+-------------------------+-----------------------------+
| inside the band                          | unit runs 3..5, mcu     | ``cov_ratio_nominal_read``, |
|                                          | runs 3, 6               | ``cov_ratio_random_read``   |
+------------------------------------------+-------------------------+-----------------------------+
| below the slowest limit (clk_i at 2 X):  | mcu run 7, expected     | the run passes only if      |
| the read is not driven at the MCU's      | failure                 | the monitor fired           |
| sample                                   |                         |                             |
+------------------------------------------+-------------------------+-----------------------------+
| above the fastest limit (clk_i at        | mcu run 8, expected     | as above                    |
| X / 2): the drive starts before the      | failure                 |                             |
| MCU's release                            |                         |                             |
+------------------------------------------+-------------------------+-----------------------------+
| setup/hold in clk_i periods: command and | unit, BFM limit timing  | \-                          |
| CS 2 T after the fall, data 2 T after    | (setup 1 ps, hold 2 T,  |                             |
| the rise, read return (N + 2) T after    | return (N + 2) T)       |                             |
| the rise                                 |                         |                             |
+------------------------------------------+-------------------------+-----------------------------+
| PROG width: accepted iff n >= W; the     | unit (directed widths   | ``cov_short_w_minus_1``,    |
| width table's bounds: accepted from      | aligned to give         | ``cov_accepted_at_w``       |
| (W + 1) T, ignored below (W - 2) T and   | n = W - 1 and n = W, at |                             |
| recorded from 2 T                        | W T at random phase, at |                             |
|                                          | (W - 2) T, (W + 1) T)   |                             |
+------------------------------------------+-------------------------+-----------------------------+

5. Bad input
============

==============================================  =======================  =====================
row of the bad-input table                      test                     cover point
==============================================  =======================  =====================
PROG falls with CS high                         unit (CS high accesses,  ``cov_cs_high_at_fall``
                                                reads see 1111), fv
CS rises during a sequence                      unit (anywhere from the  ``cov_cs_in_sequence``,
                                                capture to 2 T after     ``cov_cs_ends_drive``
                                                the rise), fv
PROG low for n < W                              unit, fv, formal         ``cov_short``
PROG glitch the synchronizer never sees         unit (glitches 1 ps to   \-
                                                3 T inside a pulse)
PROG rises after acceptance, before F + D       unit                     ``cov_read_no_drive``
PROG already low when reset releases            unit (resets in an       ``cov_release_prog_low``
                                                access)
reset_i during a sequence                       unit (from 1 ps wide),   ``cov_reset_in_sequence``
                                                fv
short pulse and clear at the same edge          unit (clear held over a  ``cov_set_wins``
                                                short pulse)
PROG high briefly inside a pulse, seen          unit glitches (new       \-
                                                sequence on the bus as
                                                it stands)
bus or CS changing at a capture point           exact per edge in the    \-
                                                model; clocks outside
                                                the limits in mcu runs
                                                7, 8
code or port outside the defined values         impossible (two bits);   \-
                                                not tested
==============================================  =======================  =====================

6. Not covered
==============

* Metastability: in simulation every first flop takes the pin at the first edge, so the
  "one edge later" half of the specification's bounds is never exercised; the width band
  (W - 2) T .. (W + 1) T is covered by phase only.
* Outputs before the first clk_i edge at power-up: from random initial state the internal
  reset may start low, which gives the flops no reset edge in simulation; the checker
  compares from the first edge on.
* Pad and board delays and the MCU's input setup at its sample.
