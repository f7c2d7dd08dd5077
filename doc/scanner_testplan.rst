======================================
bedrock-mcu scanner verification plan
======================================

How each feature, timing formula and bad-input row of the *bedrock-mcu line-side input
scanner* specification is checked, by which test, and which cover point shows that it
happened. The reference model and every check are written from that specification; the RTL is
read only for its ports.

.. contents::
   :depth: 2

1. Tests
========

======================  =====================================================================
test                    what it runs
======================  =====================================================================
``scanner_unit``        the defaults, 8 x 8 with EVT_DEPTH 16 (SYNC_STAGES 2, clk_i 100 MHz),
                        against the clock-by-clock reference model
                        ``scanner_tb_pkg::scanner_model``: the bench
                        ``tb/scanner_common/scanner_unit_bench.sv`` (directed parts, then random
                        epochs). Three runs (fixed seeds); the last (``+apb_reset=1``) resets
                        the block across transfers only: ``reset_across_transfer_test``, then
                        random epochs with three resets each at random moments of the traffic.
``scanner_unit_3x5``    the same bench at 3 x 5 with a 4-beat FIFO (N = 15, one MASK and STATE
                        word). Three runs; the first also wraps SCAN_COUNT (65,536 scans), the
                        last resets across transfers.
``scanner_unit_16x16``  the same bench at 16 x 16 with a 64-beat FIFO (N = 256, eight words).
                        Two runs; the last resets across transfers.
``fv_scanner``          the concurrent-SVA form of the formal properties at 6 x 4 with a 4-beat
                        FIFO: random contacts with bounce, configuration commits in mid-scan,
                        random back-pressure, resets. Two runs.
``formal-scanner``      SymbiYosys (``formal/scanner.sby``) at 2 x 2 with a 2-beat FIFO.
======================  =====================================================================

The contact matrix ``scanner_tb_contacts`` drives ``sense_i`` from the block's own row drive: a
column reads 0 while a driven row has its contact on it closed (one diode per contact, so no
ghosting; the specification's ghosting note is not exercised). Contacts change on even ps,
clock edges are on odd ps, so no change meets a capture edge: the first flop takes each level
at the first capture after it (no metastability in simulation). The reference harness
``scanner_tb_ref`` compares ``scan_o``, ``scan_oe_o``, ``evt_valid_o``, ``evt_data_o`` (while
valid), ``irq_o``, ``pready_o``, ``pslverr_o`` and ``prdata_o`` with the model after every clk_i
edge and 1 ps after each assertion of ``reset_i``; ``apb_tb_checker`` checks APB4 on both sides
(pready in the first access clock after a setup edge the block took, or, in an access phase with
no answer standing, one clock after the first edge the block takes, refused with read data 0);
SVA in the harness checks the event stream (valid held, data stable) and the row drive.

2. Reference model
==================

``scanner_model.step()`` is one clk_i edge out of reset: the memory clear (INIT before edges
1..N), the sequencer (idle or enabled, apply edge of a commit: max(W, N) + 1 when idle, the next
scan start when enabled, scan start with the new set or idle), row drive (row r from A + r x SET
to A + (r + 1) x SET), capture at K_r from the column pins, the debounce rule at K_r + S + 2 + c,
the offer at K_r + S + 3 + c, the done edge A + T_busy - 1, the FIFO of EVT_DEPTH beats (a beat
leaving does not make room; drop, sticky overflow, EVENT, DROP, EVT_DROPS), SCAN_COUNT and
stamps, the registers with the write checks and CFG_PENDING freeze, IRQ_STATUS (write one to
clear, set wins), ``irq_o``, and the APB completer's late refusal (read data 0) of an access
phase with no answer standing, its setup edge in reset.

3. Features
===========

+-------------------------------------------+-------------------------------------------+------------------------------+
| specification item                        | test (bench task) and check               | cover point                  |
+===========================================+===========================================+==============================+
| 3: one row driven low at a time, none     | every cycle (model compare, harness SVA   | \-                           |
| outside a scan, disabled or in reset      | ``one_row_at_most``); ``reset_mid_scan``  |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 3: columns synchronized, levels 1 open/0  | every change, model compare               | ``cover_written``            |
| closed                                    |                                           |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: scan timing table (row edges, capture, | model compare of rows and each event's    | ``cover_done``               |
| read/write/offer, done edge)              | edge                                      |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: T_busy and T_p = max(P, T_busy)        | ``period_test`` (reset values: 65,536; P  | ``cover_back_to_back_scans`` |
|                                           | above, below and equal to T_busy), random |                              |
|                                           | periods; every measured period checked    |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: debounce rule, three rows              | ``run_length_test``, ``every_line_test``, | ``cover_written``            |
|                                           | ``bounce_test``, random                   |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: D - 1 scans never reported, D reported | ``run_length_test`` at D = 1, 3, 5: a     | \-                           |
| once                                      | level held exactly D - 1 and D scans      |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: D lowered while counts run             | ``config_change_test`` (D 8 -> 3 with a   | ``cover_count_lowered``      |
|                                           | count of 5)                               |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: reset state {1, 0}, STATE all 1        | ``reset_values`` after every reset        | \-                           |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 4: detection latency                      | ``every_line_test`` at D = 1 and 3: every | \-                           |
|                                           | line closed and opened once, clean; each  |                              |
|                                           | event's latency from the contact change   |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 5: shadow set, commit, CFG_PENDING freeze | ``register_access``, ``period_test``      | ``cover_refuse_pending``     |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 5: apply edge idle = max(W, N) + 1        | ``register_access`` (write on the apply   | ``cover_apply_idle``         |
|                                           | edge refused), model                      |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 5: apply edge scanning = next scan start  | ``period_test``, ``config_change_test``,  | ``cover_apply_scanning``,    |
|                                           | random commits mid-scan                   | ``cover_commit_in_scan``     |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 5: ENABLE = 0: scan and period run out,   | ``config_change_test`` (disable mid-scan, | ``cover_apply_idle``         |
| state kept, enable continues              | change while idle, enable)                |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 5: reset, memory clear, INIT, no scan     | ``reset_values``, ``reset_mid_scan_test`` | \-                           |
| before N + 1                              |                                           |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 5: SCAN_COUNT, stamp, wrap                | model compare of every stamp;             | ``cover_stamp_wrap``         |
|                                           | ``wrap_test`` (3 x 5 run 1)               |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 6: event beat fields                      | model compare of every beat               | ``cover_written``            |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 6: FIFO depth, a leaving beat makes no    | ``fifo_full_test`` (EVT_DROPS exact,      | ``cover_dropped``,           |
| room, drop, overflow on the next beat     | DROP, ``irq_o``), 50% readiness while     | ``cover_full_with_pop``,     |
| written                                   | full                                      | ``cover_overflow_beat``      |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 6: masked line: state and STATE, no offer | ``config_change_test``, random masks      | ``cover_masked_change``      |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 6: valid held, data stable                | harness SVA ``evt_valid_held``,           | \-                           |
|                                           | ``evt_data_stable``                       |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 7: every register, reset values           | ``reset_values`` (table values, not the   | \-                           |
|                                           | model)                                    |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 7: write checks (ranges, reserved bits,   | ``register_access`` (each limit, absent   | ``cover_refuse_range``,      |
| strobes, read-only)                       | MASK bits, all partial strobes)           | ``cover_refuse_reserved``,   |
|                                           |                                           | ``cover_refuse_strb``,       |
|                                           |                                           | ``cover_refuse_read_only``   |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 7: unmapped, MASKw/STATEw with w >= W,    | ``register_access`` (150 addresses)       | ``cover_refuse_unmapped``    |
| unaligned                                 |                                           |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 7: IRQ_STATUS W1C, set wins; IRQ_EN;      | ``set_wins_test`` (clear on a done edge), | ``cover_set_wins``,          |
| irq_o                                     | ``fifo_full_test``, random                | ``cover_irq``                |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 7: APB timing, checks before the setup    | every transfer; ``register_access``       | ``cover_back_to_back``       |
| edge                                      |                                           |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+
| 7: APB timing, access phase without a     | ``reset_across_transfer_test`` (last      | ``cover_late_between``,      |
| setup edge taken: pready late with        | run): reset released between the phases   | ``cover_late_at_access``,    |
| pslverr, read data 0, nothing changed     | (2 access clocks), at the first access    | ``cover_late_held``,         |
|                                           | edge (3), held through the transfer,      | ``cover_late_in_access``     |
|                                           | asserted in the access phase after the    | (``apb_tb_checker``);        |
|                                           | setup edge; a read, a shadow write, an    | ``cover_late_read``,         |
|                                           | IRQ_STATUS clear, a commit; after the     | ``cover_late_write``,        |
|                                           | memory clear every register at its reset  | ``cover_late_w1c``,          |
|                                           | value, no commit pending; random resets   | ``cover_late_commit``        |
|                                           | in the traffic                            |                              |
+-------------------------------------------+-------------------------------------------+------------------------------+

4. Formulas
===========

Scan period, checked at every scan start that follows a scheduled start (testbench edges
between two ``scan_o`` row-0 drives against the model's T_p of the set that scan began with);
printed ``scan period: measured N expected M clk_i`` per period value. Examples from the runs:
65,536 (reset values, all sizes), 77 .. 193 at 8 x 8 (T_busy = 8 SETTLE + 13).

Detection latency, checked for every clean change of ``every_line_test`` (the level steady
from the change on, period and D steady): ``(D - 1) T_p + S + c + 3 < L <= D T_p + S + c + 3``
from the contact change, printed per column as ``detection latency: min A max B, formula C..D
clk_i``. At 8 x 8 with T_p = 96: D = 1, column 0: 7.8 .. 96.0 against 5..101; D = 3, column 7:
210.7 .. 279.6 against 204..300.

5. Bad input
============

=============================================  =================================================
specification row                              test (bench task)
=============================================  =================================================
unmapped or unaligned address                  ``register_access``; random traffic
write to a read-only register                  ``register_access``; random
write with pstrb not 1111                      ``register_access`` (every pattern); random
nonzero reserved bits                          ``register_access`` (SCAN_PERIOD[31:24], SETTLE,
                                               DEBOUNCE, absent MASK lines, CTRL, IRQ); random
SETTLE < COLS, DEBOUNCE = 0 or > 31            ``register_access``; random
CTRL or shadow write while CFG_PENDING = 1     ``period_test`` (every shadow register and CTRL
                                               refused, IRQ_EN accepted); random
SCAN_PERIOD below T_busy                       ``period_test`` (scans back to back); random
configuration written mid-scan                 ``period_test``, ``config_change_test``; random
FIFO full                                      ``fifo_full_test``; random back-pressure
evt_ready_i low for a long time                ``fifo_full_test`` (STATE exact while full)
sense_i changing after a capture edge          ``run_length_test`` changes every level a
                                               quarter clock after a capture edge
contact bouncing                               ``bounce_test`` (up to four runs, a quarter to D
                                               periods long), random
reset_i mid-scan                               ``reset_mid_scan_test`` (rows released and FIFO
                                               emptied at once, reset values, clear again);
                                               random resets
access phase without a setup edge taken        ``reset_across_transfer_test`` (four ways, four
                                               kinds, twice); random resets in the traffic
                                               (last run of each size)
=============================================  =================================================

6. Formal and its simulation
============================

``formal/fv_scanner.sv`` (2 x 2, EVT_DEPTH 2) has free column pins and reset, an APB4 requester
(protocol assumed; MASK never written; SCAN_PERIOD below 24, SETTLE up to COLS + 1, DEBOUNCE
up to 2, each written after a reset before the first commit) and an event sink that is always
ready. From the event stream alone it tracks the level each line last reported (the reset level
1 to start with). Proved by abc pdr (about 40 s):

* every event names an existing line;
* an event never repeats the level its line last reported (one event per stable change);
* at most one row is driven, released rows read 1 with no drive, and rows follow each other in
  order.

With back-pressure (drops, and a line's level unknown after a beat with the overflow bit) and
with the check that every row of a scan is driven as long as row 0 (the configuration changes
only at a scan start), the proof did not finish in 15 minutes; these are checked in
simulation only: ``tb/fv_scanner`` has all of the above as concurrent SVA, adds
``rows_of_a_scan_alike`` and runs with random back-pressure, bounce, commits mid-scan and
resets; cover properties ``cover_event_closed``, ``cover_event_open_known``,
``cover_event_overflow``, ``cover_last_row_end``. The model compare of ``scanner_unit`` checks the
same behaviour clock by clock.

7. Mutants
==========

``tests/mutants/scanner.tsv``: ten one-line faults over ``rtl/scanner/*.sv`` (five control, five
datapath), drawn once with ``tests/mutants/draw.sh``'s seeded shuf; each run against
``scanner_unit``. Nine are killed (seven by the model compare, two by the block's own
assertions); K02 (the reset value of the sequencer's row counter, set again at every scan
start) is proved equivalent by ``tests/mutants/eqy/scanner_K02.eqy``; no waiver.
