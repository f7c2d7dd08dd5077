=======================
bedrock-mcu test plan
=======================

Every feature, target, corner case and bad-input row of the requirements and of the
specification, the tests that exercise it and the cover points that show it was
exercised. The rows are written from the requirements and the specification; a row with no test
says so. Companion blocks (expander, parallel interface, supervisor, scanner) have their own
specifications and are not planned here.

.. contents::
   :depth: 2

1. Reading the tables
=====================

Tests
  ``tb/<name>/`` is run by ``make test-<name>``; each line of its ``runs`` file is one run with
  fixed seeds. A directed program ``tests/cases/<prog>.asm`` (bytes hand-assembled,
  ``<prog>.hex`` written by ``tests/cases/mkhex.py``, stimulus in ``<prog>.stim``) runs as a line
  of ``tb/core_programs/runs`` (core level, written ``core:<prog>``) or of
  ``tb/top_programs/runs`` (top level, loaded through prog, written ``top:<prog>``); both compare
  every instruction start, cycle count, event and pin change with the reference model.

Cover points
  ``cover property`` statements, counted by ``make coverage`` from Verilator's coverage data;
  the target fails if any is never hit. Three places:

  =========================================  ==================================================
  where                                      built into
  =========================================  ==================================================
  ``tb/common/bedrock_core_cover.sv``        core_programs and core_random (one line in the
                                             core harness) and every top-level test (inside
                                             the top monitor); reads the core's and its units'
                                             ports, the retirement hooks and the memory model
  ``tb/common/bedrock_tb_cover.sv``          every test built with ``tb/common/env.f``, bound
                                             into ``bedrock_mcu``; reads the top level's units'
                                             ports and the memory model
  ```COVER`` lines in the RTL                every test that builds the unit; for points inside
                                             a unit (window position, stack pointer, credits)
  =========================================  ==================================================

  A name ending in ``_XX`` stands for 256 points, one per byte value 00..ff (for example
  ``cover_top_op_XX``); ``_N`` for a numbered set given in the row. A point is hit when any run
  of any test hits it.

Status
  *covered*: a test checks the row and cover points show that it ran into it (``make
  coverage`` fails while any of them is not hit); *checked*: a test checks the row and no point
  is kept for it (a check that does not run fails the test, so the check shows the row ran);
  *no test*: no test exercises the row yet. A row also listed in "Rows without a test" is
  covered only in part; what is missing is listed there.

2. Tests
========

=================  =====  ========================================================================
test               level  what it exercises
=================  =====  ========================================================================
alu                unit   every ALU operation on every operand, carry and auxiliary carry
decoder            unit   all 256 opcodes against the opcode table
timer              unit   prescaler, counter mode, overflow, TF, load, core hold
irq_ctrl           unit   priority, in service, enables in the deciding instruction, DIS TCNTI
t1_filter          unit   every filter length: pulses of length - 1 and length, restarted runs
timing_gen         unit   30 states, boundary strobe, ALE only in running cycles
dataram            unit   64 x 8, read-during-write
ram_write_stage    unit   data RAM write stage at 6 x 8 into the data RAM, 3 x 13, 1 x 1: RESET in
                          the time step of, a few ps around and between a request's edges n, n+1,
                          n+2; back-to-back requests; requests changing at any moment
progmem            unit   2,048 words written and read back two edges after the request, a
                          write's own read returning the old word, en_i low; RESET low at the
                          port register's edge (dropped) or only at the macro's edge
                          (performed), pulses between edges, a clock stopped in RESET, contents
                          kept through RESET
ecc_codec          unit   encoder and decoder against the code, every error of weight 0..3
sync_bit           unit   synchronizer, short pulses, resets in operation
reset_sync         unit   short and long RESET pulses
reset_seq          unit   xtal released last under every clock ordering
async_fifo         unit   five sizes, clock ratios, RESET mid-traffic
handshake          unit   every value once, untorn, RESET in operation
conv_ctrl          unit   window table, tags, overrun, SEL AN mid-window
sar_seq            unit   sample, eight steps MSB first, restart, result stall, four parameter
                          sets
fv_*               unit   the formal properties as concurrent SVA in simulation (conv_ctrl,
                          ecc_codec, evt_arbiter, irq_ctrl, loader, progmem, ram_write_stage,
                          timing_gen)
refmodel           model  the reference model against hand-computed results and programs
core_programs      core   directed programs against the model (``core:<prog>``)
core_random        core   20 random 256-instruction programs against the model
top_programs       top    directed programs through prog against the model (``top:<prog>``)
top_random         top    20 random programs through prog, random T0 and T1 on odd seeds
top_loader         top    full-rate load, READ back, refusals, credits, HOLD before RUN
top_cfg_latency    top    WRITE latency: isolated, bursts, behind HOLD, RUN, READ, cfg_rsp stalled
top_conv           top    every code, channel switching, slow conv_clk and recovery, noise
top_cover_conv     top    conv_clk far below the bound: busy start handshake, one overrun per
                          window, CRR held, recovery
top_evt_overflow   top    port_evt back-pressure: drops, overflow bit, FIFO occupancy model
top_port_in        top    port_in beats sparse and in bursts against the IN loop
top_reset          top    RESET mid-instruction, mid-load, mid-config, mid-readback, at a commit,
                          at a prog WRITE or a scrub write-back in the owner's register or in the
                          memory's port register (just after an edge, mid-clock, just before the
                          next edge), in S22..S26 of a data RAM write (``ram_write_loop``)
top_cover_reset    top    RESET while running (entries, expander, conversion), with a HOLD or a
                          RUN waiting
top_cover_hold     top    HOLD and RUN at random times against interrupt entries and pull-ups
top_run_s29        top    RUNs whose hold request reaches the core in S29 (one boundary later) and
                          in S0..S28; refused RUNs, RESET in operation
top_depths_min     top    every FIFO at its smallest depth, filled; programs against the model
top_depths_max     top    every FIFO at its largest depth, filled; programs against the model
top_ecc            top    single and double errors in every kind of fetched word, prog READ, RESET
                          across the scrub
=================  =====  ========================================================================

Directed programs written for points of this plan: ``entry_after_op`` (each of the 256
opcodes as the last instruction before an interrupt entry), ``strt_cnt_edges`` (T1 falls
around the STRT CNT S24), ``pc_wrap_one_byte`` (a one-byte instruction at 7FFH),
``conv_reselect`` (SEL AN in a window's last cycle, the same channel again), ``hold_irq_loop``
and ``reset_mix`` (firmware of top_cover_hold and top_cover_reset), ``ram_write_loop`` (every
kind of data RAM write and timer entries, for top_reset).

3. Requirements
===============

3.1 Domains and reset
---------------------

=====  ==============================================  ========================  ==============================  ========
id     row                                             tests                     cover points                    status
=====  ==============================================  ========================  ==============================  ========
RD1    xtal_clk: CPU, timer, interrupts, 2,048-word    core_programs,            cover_top_op_XX                 covered
       program memory; machine cycle 30 xtal_clk,      top_programs, env ALE
       marked by ALE                                   check in every top test
RD2    conv_clk: SAR sequencer, 8-bit trial code, one  sar_seq, top_conv         restart_mid_conversion,         covered
       comparator bit per step                                                   cover_crr_XX
RD3    sys_clk: valid/ready streams                    async_fifo, every top     cover_evt_*, cover_cfg_*,       covered
                                                       test                      cover_port_in_*
RD4    RESET pin active high, asynchronous,            reset_sync, reset_seq,    cover_reset_*                   covered
       synchronized per domain, xtal released last     top_reset,
                                                       top_cover_reset
=====  ==============================================  ========================  ==============================  ========

3.2 Function
------------

=====  ==============================================  ========================  =================================  ========
id     row                                             tests                     cover points                       status
=====  ==============================================  ========================  =================================  ========
RF1    8048 set minus the removed list, plus IN A,P0,  decoder,                  cover_top_op_XX (256)              covered
       OUTL P0,A, RETI, SEL AN0/1, RAD; opcodes from   core:illegal_ops and the
       the published maps                              others, top_random
RF2    11-bit program counter                          core:pc_wrap,             cover_pc_wrap_one_byte,            covered
                                                       core:pc_wrap_one_byte     cover_pc_wrap_second_byte_at_000
RF3    single-level interrupts: T0 low first, vector   irq_ctrl, core:irq_t0,    cover_irq_t0_alone,                covered
       3; timer overflow, vector 7; only the PC        core:irq_timer,           cover_irq_timer_alone,
       pushed; RETI ends service                       core:irq_both,            cover_irq_both_at_one_decision,
                                                       core:entry_after_op       cover_irq_at_reti,
                                                                                 cover_entry_after_op_XX (256)
RF4    T1 as zero-crossing input, test input and       t1_filter, timer,         cover_fall_filter_off,             covered
       counter clock after STRT CNT                    core:timer,               cover_fall_filter_one,
                                                       core:strt_cnt_edges,      cover_fall_filter_max,
                                                       top_programs +t1_sine     cover_timer_overflow_counter_mode
RF5    SEL AN selects a channel and restarts;          top_conv,                 cover_sel_while_idle,              covered
       conversion runs continuously; sample, then 8    top:conv_reselect,        cover_sel_an0_to_an1,
       SAR steps MSB first; CRR every 4 machine        sar_seq, conv_ctrl        cover_sel_an1_to_an0,
       cycles; RAD returns the last result                                       cover_crr_XX (256)
=====  ==============================================  ========================  =================================  ========

3.3 Streams
-----------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
RS1    port_evt: one {port, value} beat per OUTL;      top_programs,             cover_evt_outl                         covered
       EVT_DEPTH deep                                  top_evt_overflow
RS2    port_evt full: beat dropped, sticky overflow    top_evt_overflow,         cover_evt_fifo_full,                   covered
       on the next accepted beat                       fv_evt_arbiter            cover_evt_dropped,
                                                                                 cover_evt_overflow_carried
RS3    port_in: P0, P1, P2 levels applied at the next  top_port_in               cover_port_in_empty_at_boundary,       covered
       machine-cycle boundary                                                    cover_port_in_fifo_full,
                                                                                 cover_port_in_two_beats_in_one_cycle,
                                                                                 cover_port_in_applied_back_to_back
RS4    cfg and cfg_rsp: P0 pull-up mask and T1 filter  top_loader,               cover_cfg_write_ok,                    covered
       length, applied atomically at a boundary        top_cfg_latency,          cover_writes_coalesced_2, _3, _4
                                                       top_reset
RS5    reserved bits nonzero or filter above           top_loader, fv_loader     cover_cfg_write_reserved,              covered
       T1_FILT_MAX: refused, old configuration kept                              cover_cfg_write_range,
                                                                                 cover_refused_reserved,
                                                                                 cover_refused_range
RS6    prog: accepted only while the core is held,     top_loader, top_reset     cover_prog_write_held,                 covered
       otherwise refused on cfg_rsp                                              cover_prog_write_not_held,
                                                                                 cover_prog_read_held,
                                                                                 cover_prog_read_not_held
RS7    SYNC_STAGES defaults to 2                       every top test at 2;      \-                                     checked
                                                       sync_bit, reset_sync,
                                                       reset_seq, async_fifo,
                                                       handshake at 2..4
=====  ==============================================  ========================  =====================================  ========

3.4 Bad input
-------------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
RB1    removed 8048 opcode: one-cycle NOP, reported    core:illegal_ops,         cover_top_op_XX (the illegal values),  covered
       on port_evt                                     top:illegal_ops           cover_evt_illegal_opcode
RB2    RAD before the first conversion after SEL AN    top_conv                  cover_rad_before_first_conversion      covered
       returns the previous CRR
RB3    SEL AN during a conversion aborts it and        top_conv, sar_seq,        restart_mid_conversion,                covered
       restarts on the new channel                     top:conv_reselect         sel_abandons_window,
                                                                                 cover_sel_in_window_cycle_0..3
RB4    conv_clk too slow: CRR holds, overrun on        top_conv, top_cover_conv  cover_overrun,                         covered
       port_evt                                                                  cover_evt_conv_overrun,
                                                                                 window_busy_handshake,
                                                                                 cover_overrun_recovered
RB5    RESET mid-instruction, mid-load, mid-config     top_reset,                cover_reset_in_c1, _c2, _e1, _e2,      covered
       leaves no partial state                         top_cover_reset           cover_reset_while_held,
                                                                                 cover_reset_loader_* (8)
=====  ==============================================  ========================  =====================================  ========

3.5 Targets
-----------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
RT1    ALE period exactly 30 xtal_clk                  timing_gen,               \-                                     checked
                                                       core_programs (period
                                                       measured), env check in
                                                       every top test
RT2    cycle counts match the model on every directed  core_programs,            cover_top_op_XX                        checked
       program and on at least 98% of 2,000 random     top_programs,
       256-instruction programs                        core_random, top_random;
                                                       the 2,000 by make
                                                       random-long (outside CI)
RT3    ideal comparator: CRR = floor(256 Vin /         top_conv (769 inputs)     cover_crr_XX (256)                     covered
       VAREF), clipped to 255, all 256 codes; a new
       result every 120 xtal_clk
RT4    cfg change within 2 machine cycles (60          top_cfg_latency           cover_writes_coalesced_2, _3, _4,      covered
       xtal_clk) of acceptance, never mid-cycle                                  cover_write_behind_hold, _run, _read
=====  ==============================================  ========================  =====================================  ========

3.6 Corner cases and required proofs
-------------------------------------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
RC1    T0 and timer overflow in the same cycle         core:irq_both, irq_ctrl   cover_irq_both_at_one_decision         covered
RC2    SEL AN1 two machine cycles into a conversion    top_conv                  cover_sel_an1_two_cycles_in            covered
RC3    a cfg commit racing RESET                       top_reset                 cover_reset_at_cfg_commit              covered
RC4    PC wrap at 2K                                   core:pc_wrap,             cover_pc_wrap_one_byte,                covered
                                                       core:pc_wrap_one_byte     cover_pc_wrap_second_byte_at_000
RC5    flag save/restore around a T0 interrupt (DA of  core:flags_save, alu      cover_irq_t0_alone                     covered
       a cleared A, later ADD A,#0AAH)
RC6    sweep of all codes and channel switching        top_conv                  cover_crr_XX, cover_sel_an0_to_an1,    covered
                                                                                 cover_sel_an1_to_an0
RC7    no crossing loses, duplicates or tears a value  make formal (async_fifo,  \-                                     checked
       (SymbiYosys)                                    handshake); their
                                                       properties in
                                                       async_fifo, handshake
=====  ==============================================  ========================  =====================================  ========

3.7 Verification environment
----------------------------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
RV1    256-resistor ladder, comparator with offset     sar_seq, top_conv         cover_crr_XX                           covered
       and noise
RV2    slow sine into T1                               top_programs (+t1_sine    cover_timer_overflow_counter_mode      covered
                                                       runs)
RV3    T0 source                                       top_random (odd seeds),   cover_irq_t0_alone                     covered
                                                       top_cover_hold,
                                                       top_cover_reset
RV4    stream BFMs with random back-pressure           every top test            cover_credits_out_*                    covered
RV5    reference model written from the documents;     refmodel, core_programs   \-                                     checked
       test programs as hex images
=====  ==============================================  ========================  =====================================  ========

4. Specification
================

4.1 Clocks, reset and hold (sections 2 and 7 "Hold")
----------------------------------------------------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
SR1    release per domain after SYNC_STAGES flops;     reset_sync, reset_seq     \-                                     checked
       conv and sys flags, xtal last
SR2    a RESET shorter than a clock resets every       reset_sync, top_reset,    cover_reset_*                          covered
       domain                                          top_cover_reset
SR3    stream ready and valid low in reset             top_reset,                \-                                     checked
                                                       top_cover_reset
SR4    after RESET: defaults, FIFOs empty, every       top_reset,                cover_reset_loader_*,                  covered
       memory word old or new, data RAM kept; every    top_cover_reset,          cover_reset_in_*_write_clock,
       program memory macro input changes only at      progmem, fv_progmem,      cover_access_dropped_by_reset
       xtal_clk edges, also at and after RESET's       make formal
       rise; what the port register holds at the rise
       is performed whole at the next edge, and the
       enables are low from there until an owner uses
       the port again
SR5    the core held after RESET until a cfg RUN       top_cover_reset,          cover_reset_while_held                 covered
                                                       top_loader
SR6    HOLD at the next instruction boundary (S27 of   top_cover_hold,           cover_cfg_hold_ok                      covered
       a last cycle, an entry included), RUN at the    top_loader, fv_loader
       next boundary; ALE only while running
SR7    a hold and an entry decided at one S27: the     top_cover_hold            cover_irq_entry_lost_to_hold           covered
       hold wins
SR8    from the first held S0 every pad released, a    top_cover_hold            cover_pullup_cut_by_hold               covered
       running pull-up pulse ends
SR9    RUN whose request falls in S29 is taken one     top_run_s29               cover_run_request_in_s29,              covered
       boundary later                                                            cover_run_s29_first_ale,
                                                                                 cover_run_request_in_s28
SR10   data RAM: its inputs change only at xtal_clk    top_reset,                cover_reset_with_ram_write_at_inputs,  covered
       edges, also from a RESET rise to the next       ram_write_stage,          cover_reset_near_edge_with_ram_*,
       edge; after RESET the array differs only in     fv_ram_write_stage,       cover_request_dropped_by_reset
       the write at its inputs at the rise, stored     make formal
       whole; the enable stays low until the core
       runs
SR11   RESET in S22..S26 of a RAM-writing              top_reset                 cover_reset_with_ram_request_in_*,     covered
       instruction's or an entry's last cycle: a                                 cover_reset_while_ram_write_decoded,
       byte decoded at S23 stored only if RESET                                  cover_reset_with_stack_bytes_split
       comes in S25 or later, one decoded at S24
       only in S26, each whole; other bytes as the
       model has them
SR12   RESET at a prog WRITE and at a scrub            top_reset                 cover_reset_in_*_write_request_clock,  covered
       write-back in each stage: in the owner's                                  cover_reset_in_*_write_clock,
       register it is dropped (either value if RESET                             cover_reset_near_edge_with_write_*
       comes within 20 ps before the port register's
       edge), in the port register it is performed
       whole; each just after an edge, mid-clock and
       just before the next edge; the words read back
       through the loader after a HOLD and compared
       whole; no other word changes; the scrub
       requested in S9, on the macro in S10
=====  ==============================================  ========================  =====================================  ========

4.2 Parameters (section 3)
--------------------------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
SP1    defaults as the table                           every top test            \-                                     checked
SP2    legal ranges checked at elaboration             make elab-params          \-                                     checked
                                                       (tests/elab/
                                                       bad_params.tsv: each
                                                       bad value fails with its
                                                       message; boundary values
                                                       elaborate)
SP3    non-default depths and SAR lengths              async_fifo (depths),      cover_depths_min_*_full (5),           covered
                                                       sar_seq (four sets),      cover_depths_max_*_full (4),
                                                       top_depths_min,           cover_depths_max_evt_above_default
                                                       top_depths_max (every
                                                       FIFO depth at its
                                                       smallest and largest);
                                                       no top-level build with
                                                       other SYNC_STAGES or SAR
                                                       lengths
=====  ==============================================  ========================  =====================================  ========

4.3 Machine cycle (section 6)
-----------------------------

=====  ==============================================  ========================  =====================================  ========
id     row                                             tests                     cover points                           status
=====  ==============================================  ========================  =====================================  ========
SM1    S29 boundary: port_in, WRITE, RUN, CRR and      top_port_in,              cover_port_in_applied_back_to_back,    covered
       converter start registered there                top_cfg_latency,          cover_writes_coalesced_2
                                                       top_conv
SM2    ALE high S0..S5, running cycles only            timing_gen,               \-                                     checked
                                                       fv_timing_gen, env
SM3    S1..S3 fetch, check and PC + 1; S10 scrub and   top_ecc                   cover_scrub_in_c1, cover_scrub_in_c2   covered
       MEM_* events
SM4    S20 samples and tick; S24 commit and events;    core:sample_edges,        cover_irq_t0_request_in_c2             covered
       S27 decisions                                   core:timer_edges
SM5    expander sequence: command S14 of C1, PROG      core:expander,            cover_exp_read_p4..p7,                 covered
       falls S19, data or release S29 of C1, sample    top:expander,             cover_exp_write_p4..p7,
       S18 of C2, PROG rises S20 of C2, latch back     top_cover_reset           cover_exp_or_p4..p7,
       S29 of C2; setup and hold table                                           cover_exp_and_p4..p7,
                                                                                 cover_pullup_p2_expander_return
SM6    conditional jumps test T0/T1 at S20 of C1, TF   core:jcc,                 cover_jtf_then_overflow_in_c2          covered
       and A/C after it; IN and RAD in C2              core:timer_edges,
                                                       top_conv
=====  ==============================================  ========================  =====================================  ========

4.4 Execution rules (section 7)
-------------------------------

=====  ==============================================  ========================  =========================================  ========
id     row                                             tests                     cover points                               status
=====  ==============================================  ========================  =========================================  ========
SX1    PC wraps 7FFH to 000H                           core:pc_wrap,             cover_pc_wrap_one_byte,                    covered
                                                       core:pc_wrap_one_byte     cover_pc_wrap_second_byte_at_000
SX2    JMP and CALL: PC = {opcode[7:5], byte 2}        core:jmp_call_pages,      cover_top_op_04..e4,                       covered
                                                       core:entry_after_op       cover_top_op_14..f4
SX3    conditional jumps and DJNZ keep the page of     core:jmp_call_pages,      cover_jcc_taken_opcode_at_page_end,        covered
       byte 2 (byte 2 at a page end: same page;        core:djnz                 cover_jcc_taken_byte2_at_page_end,
       opcode there: next page)                                                  cover_djnz_taken_opcode_at_page_end,
                                                                                 cover_djnz_taken_byte2_at_page_end
SX4    JMPP and MOVP use the page of the address       core:jmpp_movp            cover_jmpp_at_page_end,                    covered
       after the opcode                                                          cover_movp_at_page_end
SX5    stack in RAM 8..23, SP mod 8 (a ninth level     core:call_stack,          cover_stack_push_wraps,                    covered
       overwrites the first); only the PC saved        core:entry_after_op       cover_stack_pop_wraps
SX6    C and AC: ADD, ADDC, RLC, RRC, CLR C, CPL C,    alu, core:alu_ops,        cover_top_op_XX                            covered
       DA; no other instruction changes them           core:da_sweep
SX7    DA A, two steps                                 alu, core:da_sweep,       cover_top_op_57                            covered
                                                       core:flags_save
SX8    timer: STRT T clears the prescaler, T counts    timer, core:timer,        cover_timer_overflow_timer_mode            covered
       every 32 machine cycles; FF to 00 sets TF and   core:timer_edges
       the pending latch
SX9    counter: a T1 fall from S21 of the previous     timer,                    cover_timer_overflow_counter_mode,         covered
       cycle to S20 counts once; falls collected from  core:strt_cnt_edges,      cover_strt_cnt_fall_before_s24,
       the STRT CNT's S24 (a fall in S21..S23 of its   core:timer_edges          cover_strt_cnt_fall_after_s24,
       cycle is not counted); a STRT CNT while                                   cover_strt_cnt_while_counting
       counting changes nothing
SX10   JTF clears TF at S23 of C1; an overflow at S20  core:timer_edges          cover_jtf_then_overflow_in_c2              covered
       of C2 sets it again
SX11   EN/DIS I, EN/DIS TCNTI, STRT, STOP, MOV T,A     irq_ctrl,                 cover_dis_tcnti_after_overflow             covered
       act at S24; DIS TCNTI clears a latch set at     core:timer_edges,
       that S20                                        core:entry_after_op
SX12   decision at S27 of a last cycle with the S20    irq_ctrl,                 cover_irq_t0_request_in_c2,                covered
       samples of that cycle: T0 low only in C1 of a   core:sample_edges,        cover_irq_t0_low_in_c1_only,
       two-cycle instruction is not taken; a timer     top_random                cover_irq_timer_request_in_c1,
       latch set in C1 or C2 is                                                  cover_irq_timer_request_in_c2
SX13   the deciding instruction's own EN I or EN       irq_ctrl, core:irq_t0,    cover_irq_t0_enabled_by_deciding_instr,    covered
       TCNTI counts                                    core:irq_timer            cover_irq_timer_enabled_by_deciding_instr
SX14   no entry while in service; RETI clears it, a    irq_ctrl, core:irq_t0,    cover_irq_request_while_in_service,        covered
       T0 still low at RETI enters again               core:irq_both             cover_irq_at_reti
SX15   entry never between C1 and C2; any instruction  core:entry_after_op       cover_entry_after_op_XX (256)              covered
       can be the last before an entry
SX16   T0/T1 synchronizers (reset 1); filter L = 0 or  t1_filter,                cover_fall_filter_off,                     covered
       1 takes every sample, L >= 2 needs L equal      core:sample_edges,        cover_fall_filter_one,
       samples (L - 1 ignored)                         top_programs +t1_filt     cover_fall_filter_max,
                                                                                 cover_short_pulse_ignored
SX17   ports: latches FFH, OUTL at S24 of C2 with its  core:ports, top:ports     cover_evt_outl                             covered
       event, IN = level AND latch, P0 open drain
       with the configured pull-ups
SX18   P1/P2 strong pull-up, STRONG_PULLUP_CLKS, on    core:pullup,              cover_pullup_p1_outl,                      covered
       OUTL 0 to 1 and on P20-P23 after an expander    core:expander, env pad    cover_pullup_p2_outl,
       write                                           check                     cover_pullup_p2_expander_return
SX19   SEL AN hands the channel over at S24, RAD in    core:conv, top:conv       cover_top_op_80, _85, _95                  covered
       C2
SX20   illegal opcode: one-cycle NOP, PC + 1,          core:illegal_ops          cover_top_op_XX, cover_evt_illegal_opcode  covered
       ILLEGAL_OPCODE {address, opcode} at S24
=====  ==============================================  ========================  =========================================  ========

4.5 Opcode table (section 8)
----------------------------

=====  ==============================================  ========================  =========================================  ========
id     row                                             tests                     cover points                               status
=====  ==============================================  ========================  =========================================  ========
SO1    every row: opcode, bytes, cycles, flags         decoder (fields),         cover_top_op_XX (256 at the top level)     covered
                                                       core_programs,
                                                       top_programs, random
SO2    every other opcode illegal                      decoder,                  cover_top_op_XX                            covered
                                                       core:illegal_ops
SO3    every opcode as the last instruction before an  core:entry_after_op,      cover_entry_after_op_XX (256)              covered
       entry                                           top:entry_after_op
SO4    cycle counts not confirmed by a legible source  \-                        \-                                         checked
       (known issues)
=====  ==============================================  ========================  =========================================  ========

4.6 Streams, loader and events (section 9)
------------------------------------------

=====  ==============================================  ========================  =========================================  ========
id     row                                             tests                     cover points                               status
=====  ==============================================  ========================  =========================================  ========
SS1    credits: ready only with a free credit; last    top_loader,               cover_credits_out_cfg_waits,               covered
       credit to the waiting stream, else turns        top_cfg_latency           cover_credits_out_prog_waits,
                                                                                 cover_credits_out_both_wait,
                                                                                 last_credit_both_waiting
SS2    one request per xtal_clk, round robin; prog     top_loader, fv_loader     prog_waits_for_hold, write_behind_hold     covered
       not popped behind an unanswered HOLD or RUN
SS3    check order COMMAND, RESERVED, RANGE; every     top_loader,               cover_cfg_write_ok,                        covered
       command with every status it can get (RANGE     top_cfg_latency           cover_cfg_write_reserved,
       only for WRITE; NOT_HELD only for prog)                                   cover_cfg_write_range,
                                                                                 cover_cfg_write_reserved_over_range,
                                                                                 cover_cfg_read_ok,
                                                                                 cover_cfg_read_reserved,
                                                                                 cover_cfg_hold_ok,
                                                                                 cover_cfg_hold_reserved,
                                                                                 cover_cfg_run_ok, cover_cfg_run_reserved,
                                                                                 cover_cfg_other_command,
                                                                                 cover_cfg_other_command_with_reserved,
                                                                                 cover_cfg_non_write_over_range,
                                                                                 cover_refused_command, _reserved, _range
SS4    WRITEs staged before one boundary take effect   top_cfg_latency,          cover_writes_coalesced_2, _3, _4           covered
       together, the last one's fields winning, each   top_loader
       with its own response
SS5    HOLD and RUN in order from the hold queue;      top_cfg_latency,          cover_write_behind_hold,                   covered
       neither blocks later WRITEs and READs           top_loader                cover_write_behind_run,
                                                                                 cover_write_behind_read
SS6    prog WRITE and READ held: stored or read back;  top_loader, fv_loader,    cover_prog_write_held,                     covered
       not held: NOT_HELD, memory unchanged; a held    make formal               cover_prog_write_not_held,
       WRITE in the memory's port register at P + 2                              cover_prog_read_held,
       (stored at P + 3); a held READ's word into the                            cover_prog_read_not_held
       completion queue at P + 4 and not before, its
       response written at P + 6 at the earliest and
       at once from there when none is ahead of it
SS7    responses in request order, one per request     every top test (env),     \-                                         checked
                                                       fv_loader
SS8    memory error raises the hold request, sticky    top_ecc                   cover_memory_error_raises_hold,            covered
       mem_error in responses until RUN                                          cover_rsp_mem_error_flag
SS9    RESET clears stage, take register, hold queue,  top_reset,                cover_reset_loader_idle, _take,            covered
       memory unit and completion queue at once        top_cover_reset           _staged_write, _hold_wait, _run_wait,
                                                                                 _prog_write, _prog_read,
                                                                                 _responses_queued
SS10   WRITE latency budget (42 xtal_clk at the        top_cfg_latency           cover_write_behind_hold                    covered
       defaults) in bursts, behind HOLD, RUN, READ,
       prog traffic, cfg_rsp stalled
SS11   port_in: one beat per boundary, all three       top_port_in               cover_port_in_*                            covered
       ports at once, every beat in order
SS12   port_evt: order CONV_OVERRUN, MEM_*, OUTL or    fv_evt_arbiter,           cover_evt_outl, cover_evt_illegal_opcode,  covered
       ILLEGAL_OPCODE within a cycle; drop when full,  top_evt_overflow          cover_evt_conv_overrun,
       overflow on the next written beat                                         cover_evt_mem_corrected,
                                                                                 cover_evt_mem_uncorrectable,
                                                                                 cover_evt_dropped
=====  ==============================================  ========================  =========================================  ========

4.7 Converter (section 10)
--------------------------

=====  ==============================================  ========================  =========================================  ========
id     row                                             tests                     cover points                               status
=====  ==============================================  ========================  =========================================  ========
SC1    window of 4 machine cycles from the first SEL   conv_ctrl, top_conv,      cover_sel_while_idle                       covered
       AN; idle after reset and hold                   fv_conv_ctrl
SC2    SEL AN in each machine cycle of a window: the   top_conv,                 cover_sel_in_window_cycle_0, _1, _2, _3,   covered
       running window abandoned (no CRR update, no     top:conv_reselect,        sel_abandons_window
       overrun), also in its last cycle                conv_ctrl
SC3    each channel switch                             top_conv,                 cover_sel_an0_to_an1,                      covered
                                                       top:conv_reselect         cover_sel_an1_to_an0,
                                                                                 cover_sel_an0_again, cover_sel_an1_again
SC4    tag per start; a stale result discarded         conv_ctrl, top_conv       late_result_discarded                      covered
SC5    start only into a ready handshake; a busy one   top_cover_conv            window_busy_handshake                      covered
       leaves the window without a start
SC6    SAR: sample, 8 steps, trial r OR 2^b, restart   sar_seq                   restart_mid_conversion,                    covered
       on any start; last step stretched while the                               last_step_stretched
       result is not taken
SC7    slow conv_clk: one CONV_OVERRUN per missed      top_conv, top_cover_conv  cover_overrun, cover_overrun_recovered,    covered
       window, CRR holds; recovery at the first                                  cover_evt_conv_overrun
       window after
SC8    CRR every value                                 top_conv                  cover_crr_XX (256)                         covered
SC9    RAD between SEL AN and the first result:        top_conv                  cover_rad_before_first_conversion          covered
       previous CRR
=====  ==============================================  ========================  =========================================  ========

4.8 Program memory ECC (section 11)
-----------------------------------

=====  ==============================================  ========================  =========================================  ========
id     row                                             tests                     cover points                               status
=====  ==============================================  ========================  =========================================  ========
SE1    extended Hamming code: encoder and decoder      ecc_codec, fv_ecc_codec   \-                                         checked
SE2    single-bit error at each bit of the 13-bit      top_ecc                   cover_scrub_bit_0 .. _12,                  covered
       fetched word: corrected, written back at S10,                             cover_scrub_in_c1, cover_scrub_in_c2,
       MEM_CORRECTED                                                             cover_evt_mem_corrected
SE3    uncorrectable fetch: no commit, held from the   top_ecc                   cover_uncorrectable_in_c1,                 covered
       next boundary, MEM_UNCORRECTABLE                                          cover_uncorrectable_in_c2,
                                                                                 cover_evt_mem_uncorrectable
SE4    prog READ returns the corrected byte and its    top_ecc                   cover_prog_read_corrected,                 covered
       status, no write-back                                                     cover_prog_read_uncorrectable
SE5    RESET during a scrub: its write-back request    top_ecc (+reset_sweep),   cover_reset_during_scrub,                  covered
       (S9) is dropped, in the memory's port register  top_reset                 cover_reset_in_scrub_write_clock,
       (S10) it is stored whole; the macro's inputs                              cover_reset_in_scrub_write_request_clock
       change only at xtal_clk edges
=====  ==============================================  ========================  =========================================  ========

4.9 Bad input (section 12)
--------------------------

=====  ==============================================  ========================  =========================================  ========
id     row                                             tests                     cover points                               status
=====  ==============================================  ========================  =========================================  ========
SB1    removed or undefined opcode                     core:illegal_ops          cover_evt_illegal_opcode                   covered
SB2    RAD before the first conversion after SEL AN    top_conv                  cover_rad_before_first_conversion          covered
SB3    SEL AN during a conversion                      top_conv,                 sel_abandons_window,                       covered
                                                       top:conv_reselect         restart_mid_conversion
SB4    conv_clk too slow                               top_conv, top_cover_conv  cover_overrun, window_busy_handshake       covered
SB5    port_evt full                                   top_evt_overflow          cover_evt_dropped                          covered
SB6    cfg reserved bits, unknown command, filter      top_loader                cover_refused_command,                     covered
       above T1_FILT_MAX                                                         cover_refused_reserved,
                                                                                 cover_refused_range
SB7    prog WRITE or READ while the core runs          top_loader                cover_prog_write_not_held,                 covered
                                                                                 cover_prog_read_not_held
SB8    single-bit error in a fetched word              top_ecc                   cover_scrub_bit_*                          covered
SB9    uncorrectable fetched word                      top_ecc                   cover_uncorrectable_in_c1                  covered
SB10   RESET mid-instruction, mid-load, mid-config,    top_reset,                cover_reset_in_c1, _c2, _e1, _e2,          covered
       mid-scrub, mid-readback                         top_cover_reset, top_ecc  cover_reset_mid_expander,
                                                                                 cover_reset_mid_conversion,
                                                                                 cover_reset_loader_prog_write,
                                                                                 cover_reset_loader_prog_read,
                                                                                 cover_reset_during_scrub,
                                                                                 cover_reset_in_loader_write_clock,
                                                                                 cover_reset_in_scrub_write_clock,
                                                                                 cover_reset_in_*_write_request_clock
=====  ==============================================  ========================  =========================================  ========

4.10 Unit interfaces (section 13)
---------------------------------

Each unit has its own test against its interface text; the top-level points above show the
unit in use.

=================================  =================================  ==============================
unit                               tests                              unit points
=================================  =================================  ==============================
bedrock_sync_bit                   sync_bit                           \-
bedrock_reset_sync/seq             reset_sync, reset_seq              \-
bedrock_async_fifo                 async_fifo, make formal            \-
bedrock_handshake                  handshake, make formal             \-
bedrock_progmem                    progmem, fv_progmem, make formal   cover_access_dropped_by_reset
bedrock_ecc_enc, ecc_dec           ecc_codec, fv_ecc_codec            \-
bedrock_dataram                    dataram                            \-
bedrock_ram_write_stage            ram_write_stage,                   cover_request_dropped_by_reset
                                   fv_ram_write_stage, make formal,
                                   top_reset
bedrock_timing_gen                 timing_gen, fv_timing_gen          \-
bedrock_decoder, alu               decoder, alu                       \-
bedrock_timer                      timer                              cover_timer_*,
                                                                      cover_strt_cnt_*
bedrock_irq_ctrl                   irq_ctrl, fv_irq_ctrl              cover_irq_*
bedrock_t1_filter                  t1_filter                          cover_fall_filter_*,
                                                                      cover_short_pulse_ignored
bedrock_port_unit                  core_programs                      cover_exp_*, cover_pullup_*
bedrock_core                       core_programs, core_random         cover_stack_push_wraps,
                                                                      cover_stack_pop_wraps
bedrock_rsp_credit                 top_loader                         cover_credits_out_*,
                                                                      last_credit_both_waiting
bedrock_loader and units           fv_loader, top_loader              write_behind_hold,
                                                                      prog_waits_for_hold,
                                                                      cover_refused_*
bedrock_port_in_apply              top_port_in                        cover_port_in_*
bedrock_evt_arbiter                fv_evt_arbiter, top_evt_overflow   cover_evt_dropped
bedrock_conv_ctrl                  conv_ctrl, fv_conv_ctrl            cover_sel_*, cover_overrun*,
                                                                      window_busy_handshake,
                                                                      sel_abandons_window,
                                                                      late_result_discarded
bedrock_sar_seq                    sar_seq                            restart_mid_conversion,
                                                                      last_step_stretched
=================================  =================================  ==============================

5. Rows without a test
======================

=====  ======================================================================================
row    what is missing
=====  ======================================================================================
SP3    no top-level build with non-default SYNC_STAGES or SAR lengths
=====  ======================================================================================

The unconfirmed cycle counts (SO4) are a question of the sources, on the known-issues list:
the tests follow the opcode table.
