==========================================
bedrock-ppi verification plan
==========================================

How each feature, latency, rate and bad-input row of the *bedrock-ppi parallel peripheral
interface* specification is checked, by which test, and which cover point
shows that it happened. The reference model and every check are written from that
specification (and, for the original's behaviour, from the *KR580VV55 operation description*,
its sections on the control word, mode 0, mode 1, mode 2 and port C bit set/reset); the RTL is
read only for its ports.

.. contents::
   :depth: 2

1. Tests
========

=====================  ========================================================================
test                   what it runs
=====================  ========================================================================
``ppi_regs``           reset values; all 128 mode-set words three times in random order, each
                       with CONTROL read back, port writes accepted or refused as the mode
                       says, a PORT_C write, all 16 bit set/reset words in random order with
                       PORT_C read after each, and the ports read; mode 0 pins held and read
                       exactly; about 5,200 refused writes and reads (strobes, reserved bits,
                       port writes in input modes, unmapped and unaligned addresses), each
                       checked to change nothing; 400,000 random transfers with drifting pins
                       and resets between transfers. Runs at SYNC_STAGES 2 and 3.
``ppi_mode1``          every group pair with a mode 1 group (A mode 1 in or out with B mode 0 in
                       or out or mode 1 in or out; A mode 0 with B mode 1 in or out), three
                       sweeps, each at the minimum widths, at random timing and clocked, polled
                       and interrupt driven, 60 bytes each way checked end to end, with APB
                       traffic racing the strobes; directed and free-running overruns; pulses
                       shorter than the minimum; 400 rounds cut short by a mode set (same word
                       or random) or a reset in mid-handshake. Runs at S = 2, 3, 2.
``ppi_mode2``          the same for mode 2 with group B in mode 0 in or out or mode 1 in or out
                       (six sweeps), input and output on the shared port A; the ACK-gated drive
                       directed (ACKA with the buffer empty, ACKA low at the mode set, the drive
                       window at the peripheral's limits, a pin conflict). Runs at S = 2, 4, 2.
``ppi_timing``         every latency of section 11 measured from a pin change at a random point
                       of the period or from an APB setup edge, 100 rounds; the same-edge races
                       and bad inputs of sections 8 and 13 set up edge-exactly, 20 rounds; data
                       at setup 0 / hold 2, 200 strobes. Runs at S = 2 and 3.
``ppi_rate``           back-to-back interlocked transfers in mode 1 in, mode 1 out, mode 2 in and
                       mode 2 out, and the input ceiling, 500 transfers each, at S = 2, 3 and 4
                       in one run; every figure compared with the formula of section 12.
``fv_ppi``             the concurrent-SVA form of the formal properties (``fv_ppi_sva``) on the
                       pins, with random APB transfers of every kind, every pin toggled at
                       random times and resets; 3,000,000 clocks per run, two runs.
``formal-ppi``         SymbiYosys (``formal/ppi.sby``): the same properties proved by abc pdr on
                       the whole block with free pins, reset and APB requester, at S = 2 and
                       S = 3; a cover task reaches each property's trigger.
``ppi_apb_reset``      reset released at the setup or access edge of an APB read or mode-set
                       write (eight rounds): the access phase is answered one clock after the
                       first edge of it the block takes, refused with data 0, and CONTROL
                       keeps its reset value.
=====================  ========================================================================

Every run starts from random initial state (``+verilator+rand+reset+2``) with ``reset_i``
raised before the first clock edge; every environment has a cycle watchdog. In simulation a pin
change never meets a rising clk_i edge (rising edges at 2 mod 4 ps, pin changes at 0 mod 4 ps,
clocked agents 1 ns after an edge), so nothing is metastable: the first flop takes a change at
the first edge after it, and the checks use the specification's bounds without the late-flop
period.

2. Environment and reference model
==================================

``ppi_tb_pkg::ppi_ref`` is stepped 1 ps before every rising edge with the levels the flops are
about to take (``reset_i``, the APB inputs, the pins) and holds its own reset synchronizer
(released SYNC_STAGES edges after ``reset_i`` falls), pin synchronizers and STB/ACK edge
detectors. Per edge it applies section 4 (decode and write checks at the setup edge, read data
and the IBF side effect from the state before it, writes at the access edge of an answered
transfer), section 5 (mode set clearing, CONTROL, bit set/reset by the bit's role), the
section 8 state machines in their priority order, section 10 (INTR from the new values and the
ACK levels seen before the edge) and the section 6 pads. ``ppi_tb_env`` compares ``prdata_o``
(except in a write's access phase, where the specification leaves it open), ``pready_o``,
``pslverr_o``, ``pa_o``, ``pa_oe_o``, ``pb_o``, ``pb_oe_o``, ``pc_o``, ``pc_oe_o`` and ``irq_o``
with the model at every falling edge, and the model is reset asynchronously with the block.
Each edge returns what it did (``ppi_evt_t``), from which the cover points are made.

Around the model: ``ppi_tb_apb`` (APB4 requester: setup phase driven 1 ns after an edge, access
phase one clock later and held until pready, random address/data/strobes while idle),
``ppi_tb_apb_check`` (requester and completer rules: access after setup with everything held
until pready, strobes 0 on reads, pready in the first access clock after a setup edge taken out
of reset, the late answer (pslverr, data 0) one clock after the first taken edge of an access
phase whose setup edge fell in reset, pready nowhere else, pslverr only with pready, read data
0 outside it), ``ppi_tb_strobe_src`` (drives a byte and pulses STB: minimum, random
beyond it, short pulses, or clocked; interlocked or free running) and ``ppi_tb_ack_sink`` (waits
for OBF_N low, pulses ACK, takes the byte at the fall in mode 1 and once driven in mode 2, and
checks it against the bytes written). The pads model the block's drive, a test's direct drive or
a peripheral, else a floating level that drifts; a pin driven from both sides is an error unless
a test makes the conflict on purpose. The CPU side (``cpu_run``) polls port C, or waits for
``irq_o`` with the INTE bits set and then reads port C, reads each input byte once (checked
against its source) and writes each output byte once the buffer is empty (handed to its sink).

3. Features
===========

+-------------------------------------------------+---------------------------------------------+--------------------------------+
| specification item                              | test and check                              | cover point                    |
+=================================================+=============================================+================================+
| 2: reset state (CONTROL 9BH, pads released,     | ``ppi_regs`` reset values (explicit);       | ``cover_reset_busy``           |
| flags, latches and APB outputs 0), release      | every test: model compare from the first    |                                |
| after S edges                                   | reset; ``ppi_mode1``/``ppi_mode2`` reset    |                                |
|                                                 | aborts (pads released 4 ps after reset_i)   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 2: SYNC_STAGES 2..4                             | runs at S = 2, 3 and 4; formal at 2 and 3   | \-                             |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 3: pads per bit, ``pa_o``/``pb_o`` always the   | model compare every clock; formal           | ``g_mode_word[*]``             |
| latch, drive enables all equal                  | ``port_a/b_drive``                          |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 4: register map, unmapped and unaligned offsets | ``ppi_regs`` refusals and random traffic    | ``g_refuse_write[1..2]``,      |
|                                                 |                                             | ``cover_read_unmapped``,       |
|                                                 |                                             | ``cover_read_unaligned``       |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 4: write checks (strobes, reserved bits,        | ``ppi_regs`` per mode (explicit pslverr)    | ``g_refuse_write[3..6]``       |
| PORT_A/B in input modes), refused writes change | and refusals (registers and pads snapshot   |                                |
| nothing                                         | before and after); formal ``err_q``         |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 4: APB timing (answer at the setup edge, write  | APB checker every clock; model compare;     | ``cover_read_a_clears``,       |
| at the access edge, read side effect at setup)  | ``ppi_timing`` APB latencies                | ``cover_read_b_clears``        |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 4: access phase whose setup edge fell in reset: | ``ppi_apb_reset`` reads and mode-set writes | ``cover_late_answer``          |
| answered at its second edge, pslverr, data 0,   | (pready clock, pslverr, data 0, CONTROL 9BH |                                |
| changes nothing                                 | after, explicit); APB checker               |                                |
|                                                 | ``late_answer_refused``; model compare;     |                                |
|                                                 | formal ``late_q``                           |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 5: mode-set decode, bits 5 and 4 ignored in     | all 128 words in ``ppi_regs``; mode 2 words | ``g_mode_word[0..127]``        |
| mode 2                                          | with random bits 5 and 4 in ``ppi_mode2``   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 5: everything a mode set clears, even the same  | ``ppi_regs``; aborts in ``ppi_mode1/2``     | ``cover_mode_set_busy``,       |
| word                                            | (IBF, INTR low, OBF_N high, STATUS 0        | ``cover_mode_set_discard``     |
|                                                 | explicit); formal ``*_mode_set``            |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 5: CONTROL reads the last mode-set word         | ``ppi_regs`` explicit after every word;     | \-                             |
|                                                 | formal ``control_reads_last_word``          |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 5: bit set/reset by role (free output, free     | ``ppi_regs``: 16 words in every one of the  | ``g_bsr[0..15]``,              |
| input, STB/ACK INTE, status output)             | 128 modes, PORT_C read after each           | ``g_bsr_role[0..23]``          |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 6: port C roles of group A (4 rows) and B (3    | model compare of ``pc_o``/``pc_oe_o`` in    | ``g_mode_word[*]``             |
| rows)                                           | every mode; explicit ``pc_oe_o`` per mode   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 6: INTE positions, reachable only as STB/ACK    | ``ppi_regs`` bit set/reset; formal INTE     | ``g_bsr_role[16..18]``         |
|                                                 | shadow                                      |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 6: reads per register and mode, port C per bit  | model compare of every read; mode 0 pins    | ``cover_read_a_clears``        |
|                                                 | held and read exactly (explicit)            |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 6: writes per register and mode                 | ``ppi_regs``; PORT_C writes in every mode   | \-                             |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 7: take edge P + S, seen level                  | model synchronizers; ``ppi_timing``         | \-                             |
|                                                 | latencies                                   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 7: setup 0 / hold 2 at the limits               | ``ppi_timing`` data window (explicit byte); | ``cover_in_load_a/_b``         |
|                                                 | ``TIMING_MIN`` sources                      |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 7: minimum widths 2 T, ACKA S + 2 in mode 2     | ``TIMING_MIN`` and ``TIMING_CLOCKED``       | \-                             |
|                                                 | peripherals; ``ppi_rate``                   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 7: mode 2 drive window                          | ``ppi_mode2`` window limits with the pad    | ``cover_drive_on``,            |
|                                                 | conflict check on; ``ppi_timing`` latencies | ``cover_drive_off``            |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 8: input state machine (IDLE, STROBED, FULL),   | ``ppi_mode1``/``ppi_mode2`` (model, end-to- | ``cover_in_load_a/_b``,        |
| its four priorities                             | end bytes); ``ppi_timing`` races; formal    | ``cover_in_full_a/_b``,        |
|                                                 | ``ibf_*``                                   | ``cover_in_read_full_a/_b``,   |
|                                                 |                                             | ``cover_in_read_strobed_a/_b`` |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 8: read in STROBED, rise then changes nothing   | ``ppi_timing`` read_in_strobed (explicit)   | ``cover_in_read_strobed_a/_b`` |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 8: output state machine (EMPTY, FULL),          | ``ppi_mode1``/``ppi_mode2``; ``ppi_timing`` | ``cover_out_fill_a/_b``,       |
| priorities                                      | race; formal ``obf_*``                      | ``cover_out_take_a/_b``,       |
|                                                 |                                             | ``cover_out_replace_a/_b``     |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 9: mode 2 halves independent, one INTRA         | ``ppi_mode2`` input and output interleaved  | ``cover_mode2_in_full``,       |
|                                                 |                                             | ``cover_mode2_out_take``,      |
|                                                 |                                             | ``cover_mode2_intr_rise``      |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 9: ACK-gated drive, also with OBF 0 and at a    | ``ppi_mode2`` drive_directed (explicit);    | ``cover_drive_empty``,         |
| mode set with ACKA low                          | formal ``mode2_*``                          | ``cover_mode_set_acka_low``    |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 9, 13: input latch takes ``pa_i`` whatever      | ``ppi_mode2`` conflict_directed (explicit   | \-                             |
| drives                                          | latch = AND of both drivers)                |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 10: INTR per mode, irq_o = INTRA or INTRB       | model compare; interrupt-driven rounds;     | ``cover_intr_rise_a/_b``       |
|                                                 | formal ``intr*_needs_inte``,                |                                |
|                                                 | ``irq_is_intra_or_intrb``                   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| 10: INTE set with the condition true raises     | ``ppi_timing`` (INTE set to INTR at s + 1); | \-                             |
| INTR at once                                    | ``ppi_rate`` output rounds start that way   |                                |
+-------------------------------------------------+---------------------------------------------+--------------------------------+
| every group mode pair in strobed operation      | ``ppi_mode1``, ``ppi_mode2``                | ``g_mode_pair[1..11]``         |
+-------------------------------------------------+---------------------------------------------+--------------------------------+

4. Latencies (section 11)
=========================

Measured in ``ppi_timing`` from a pin change at a random point of the period after an edge (P is
the next edge): the output must change at edge P + S exactly and the time from the change must be
more than S and at most S + 1 periods. APB latencies are counted from the transfer's setup edge
s. Both ports for the strobe and acknowledge rows; 100 rounds at S = 2 and at S = 3.

+---------------------------------------+-------------------------------------+--------+
| event                                 | check                               | result |
+=======================================+=====================================+========+
| STB fall to IBF high, latch loaded    | edge P + S; latch read back         | pass   |
+---------------------------------------+-------------------------------------+--------+
| STB rise to INTR high (INTE 1)        | edge P + S, ``irq_o`` the same edge | pass   |
+---------------------------------------+-------------------------------------+--------+
| ACK fall to OBF_N high                | edge P + S                          | pass   |
+---------------------------------------+-------------------------------------+--------+
| ACK rise to INTR high (INTE 1, OBF 0) | edge P + S, ``irq_o`` the same edge | pass   |
+---------------------------------------+-------------------------------------+--------+
| ACKA fall / rise to mode 2 drive      | edge P + S each                     | pass   |
+---------------------------------------+-------------------------------------+--------+
| APB write to OBF_N low, INTR low,     | s + 1                               | pass   |
| byte on the port                      |                                     |        |
+---------------------------------------+-------------------------------------+--------+
| APB read to IBF, INTR, irq_o low      | s                                   | pass   |
+---------------------------------------+-------------------------------------+--------+
| bit set/reset to pin, INTE to INTR    | s + 1                               | pass   |
+---------------------------------------+-------------------------------------+--------+
| mode set to pads                      | s + 1                               | pass   |
+---------------------------------------+-------------------------------------+--------+

5. Rates (section 12)
=====================

``ppi_rate`` sets up the specification's interlocked measurement: clocked peripheral and CPU
(each samples the block's outputs at an edge and acts in the period after it), STB and ACK low
for exactly 2 T (ACKA S + 2 T in mode 2, the byte taken at the edge it decides to raise ACKA),
only the INTE of the measured direction set. The figure is 500 transfers over the clocks between
the first and the last STB fall (input) or write access edge (output); the test fails unless it
equals the formula exactly. The ceiling runs STB every 4 T, free running, with one read per
strobe whose setup edge is 1 or 4 periods after the strobe's take edge (4: at the next strobe's
take edge), every byte checked and OVR 0 at the end.

==========  ===========  ==============================  ==============================  ==============================
mode        formula      S = 2                           S = 3                           S = 4
==========  ===========  ==============================  ==============================  ==============================
1 in        1/(S+6)      4000 clk_i, 37.50 M/s           4500 clk_i, 33.33 M/s           5000 clk_i, 30.00 M/s
1 out       1/(S+7)      4500 clk_i, 33.33 M/s           5000 clk_i, 30.00 M/s           5500 clk_i, 27.27 M/s
2 in        1/(S+6)      4000 clk_i, 37.50 M/s           4500 clk_i, 33.33 M/s           5000 clk_i, 30.00 M/s
2 out       1/(2S+7)     5500 clk_i, 27.27 M/s           6500 clk_i, 23.08 M/s           7500 clk_i, 20.00 M/s
ceiling     1/4          2000 clk_i, 75.00 M/s           2000 clk_i, 75.00 M/s           2000 clk_i, 75.00 M/s
==========  ===========  ==============================  ==============================  ==============================

Every measured figure equals its formula (M/s at 300 MHz). The run prints one line per figure:
``rate <mode>: N transfers in M clk_i = R Mtransfers/s at 300 MHz; spec formula F``.

6. Bad input (section 13)
=========================

+----------------------------------------------------+-------------------------------------------+-------------------------------+
| condition                                          | test and check                            | cover point                   |
+====================================================+===========================================+===============================+
| PORT_C write touching handshake bits               | ``ppi_regs`` (every mode), bystander      | \-                            |
|                                                    | writes in ``ppi_mode1/2``; model          |                               |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| bit set/reset of a handshake output or free input  | ``ppi_regs``, all 16 words in every mode  | ``g_bsr_role[*]``             |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| PORT_A / PORT_B write while the port is an input   | ``ppi_regs`` explicit pslverr and         | ``g_refuse_write[5..6]``      |
|                                                    | snapshot; bystander writes in rounds      |                               |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| mode set during a handshake                        | 400 abort rounds per run in ``ppi_mode1`` | ``cover_mode_set_busy``,      |
|                                                    | and ``ppi_mode2`` (pins, STATUS explicit) | ``cover_mode_set_discard``    |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| STB falls again while IBF is 1: overwrite, OVR,    | ``ppi_mode1`` overwrite_directed          | ``cover_overrun_a/_b``,       |
| clear by write 1, set wins over the clearing write | (explicit), free-running rounds;          | ``cover_ovr_w1c_race_a/_b``,  |
|                                                    | ``ppi_timing`` race_ovr_at_w1c            | ``cover_status_w1c``          |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| STB fall taken at a read's setup edge              | ``ppi_timing`` race_read_at_take (old     | ``cover_read_take_race_a/_b`` |
|                                                    | byte returned, IBF kept, no OVR, new byte |                               |
|                                                    | read next)                                |                               |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| ACK fall taken at a port write's access edge       | ``ppi_timing`` race_write_at_ack          | ``cover_write_ack_race_a/_b`` |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| port write while OBF is 1                          | ``ppi_timing``; polled rounds             | ``cover_out_replace_a/_b``    |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| ACK pulse with OBF 0 (INTR low; mode 2 drive)      | ``ppi_timing`` ack_with_empty_buffer;     | ``cover_ack_empty_a/_b``,     |
|                                                    | ``ppi_mode2`` drive_directed              | ``cover_drive_empty``         |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| STB or ACK pulse shorter than 2 T                  | ``TIMING_GLITCH`` rounds (model decides   | \-                            |
|                                                    | each pulse)                               |                               |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| STB already low at a mode set                      | ``ppi_timing`` stb_low_at_mode_set        | ``cover_mode_set_stb_low``    |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| STB or ACK low when reset releases                 | ``ppi_timing`` stb_low_at_reset           | \-                            |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| data changing inside the setup/hold window         | random sources change data after their    | \-                            |
|                                                    | hold; ``TIMING_GLITCH`` (model)           |                               |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| peripheral driving port A while ``pa_oe_o`` = 1    | ``ppi_mode2`` conflict_directed           | \-                            |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| unmapped or unaligned address                      | ``ppi_regs`` (pslverr, data 0, snapshot)  | ``cover_read_unmapped``,      |
|                                                    |                                           | ``cover_read_unaligned``      |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| write with bad strobes or reserved bits            | ``ppi_regs``                              | ``g_refuse_write[3..4]``      |
+----------------------------------------------------+-------------------------------------------+-------------------------------+
| ``reset_i`` mid-handshake                          | abort rounds with reset (pads released at | ``cover_reset_busy``          |
|                                                    | once, CONTROL 9BH after)                  |                               |
+----------------------------------------------------+-------------------------------------------+-------------------------------+

7. Formal properties
====================

``formal/fv_ppi.sv`` keeps, from the pins alone, the block's reset and port C synchronizers, the
control word and the INTE bits as accepted writes leave them, and checks with immediate
assertions (the same properties, named alike, are concurrent SVA in ``tb/fv_ppi/fv_ppi_sva.sv``):

* IBF A and B rise only at a taken STB fall, fall only at a read of the port or a mode set, and
  are low after a mode set;
* OBF_N A and B fall only at an accepted write, rise only at a taken ACK fall or a mode set, and
  are high after a mode set;
* port A in mode 2 is driven exactly while ACKA was seen low before the edge; elsewhere ports A
  and B drive by their direction, all bits alike; STB and ACK pins are never driven;
* INTRA and INTRB only with their INTE; ``irq_o`` is INTRA or INTRB;
* ``pa_o`` and ``pb_o`` change only at an accepted write of the port or a mode set, which clears
  them;
* APB: pready only in the clock after a setup edge taken out of reset and always then, or one
  clock late, refused with data 0, for an access phase whose setup edge fell in reset; pslverr
  exactly for the refused transfers, read data 0 outside pready, CONTROL reads the last mode-set
  word, nothing driven and no pready in reset.

``make formal-ppi``: 32 assertions proved by abc pdr at S = 2 and at S = 3, and the 8 covers
reached (smtbmc yices, depth 24).

8. Mutants
==========

``tests/mutants/ppi.tsv``: ten one-line faults drawn once with ``tests/mutants/draw.sh`` over
``rtl/ppi`` (five control, five datapath). ``MUTANT_TABLE=tests/mutants/ppi.tsv
MUTANT_JOBS=2 tests/mutants/run_mutants.sh``: 10 killed, none survived, no waiver
(``ppi_regs`` kills eight, ``ppi_mode1`` and ``ppi_mode2`` one each, one of them first by the
block's own write assertion).

9. Known issues
===============

None beyond those in the known-issues list. The block's completer assertion now requires a setup edge taken out of reset
before it demands pready in the access phase, and the specification states both late-answer
cases (reset released between the phases: two access clocks; at the access phase's first
edge: three), as ``ppi_apb_reset`` checks them.
