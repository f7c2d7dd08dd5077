=========================
bedrock-mcu specification
=========================

bedrock-mcu is a cycle-exact, 8022-compatible microcontroller block for a line-card ASIC.
Supervisory firmware written for the 8022 runs unchanged: every instruction takes the
original's number of machine cycles and a machine cycle is 30 ``xtal_clk``, marked by ALE.

This is the specification of release 1.0 of the block. What was run for the release, with its
figures and their make targets, and what was not run, is in the README; open points are in
the known-issues list.

References, cited by title and section throughout:

* [8022D] *8022 microcomputer description* (Polish text): sections "Porty", "Wejście T0",
  "System przerwań", "Przetwornik analogowo-cyfrowy", "Lista rozkazów".
* [MCS48] Intel, *MCS-48 Family of Single Chip Microcomputers User's Manual*, chapter
  "Instruction Set" (instruction descriptions) and the *8022 Instruction Set Summary* page.
* [UZ80AS] uz80as cross-assembler, Intel 8021/8022/8041/8048 target, opcode match table
  (which instructions belong to the 8022 and their opcodes).
* [BOWEN] J. P. Bowen, *8022 Single-Chip Microcomputer Instruction Set Summary*, Oxford
  University Computing Laboratory, issue 1.1, 1985.
* [BOWEN21] J. P. Bowen, *8021 Single-Chip Microcomputer Instruction Set Summary*, Oxford
  University Computing Laboratory, issue 1.1, 1985.

.. contents::
   :depth: 2

1. Block diagram
================

::

              sys_clk               |                xtal_clk                                 | conv_clk
                                    |                                                         |
   prog    >--[async FIFO]----------+--> loader ----write----> progmem 2048x8                |
   cfg     >--[async FIFO]----------+--> (cfg, hold/run)          | fetch                     |
   cfg_rsp <--[async FIFO]----------+---      | config, hold      v                           |
   port_in >--[async FIFO]----------+--> port-input apply ---> core (decoder, ALU, sequencer,   |
   port_evt<--[async FIFO EVT_DEPTH]+--- event arbiter <----- data RAM, timer, interrupts,      |
                                    |       ^ overrun           ports, expander, T0/T1)       |
                                    |   converter controller <-- SEL AN / RAD --> pins         |
                                    |       | start{ch,tag}  ^ result{code,tag}               |
                                    |       +--[handshake]---+--[handshake]--> SAR sequencer --+--> ladder/comparator
   timing generator: 30 xtal_clk per machine cycle, state number, boundary strobe, ALE
   reset sequencer: RESET -> reset synchronizer per domain, xtal_clk released last

Every crossing between domains goes through one CDC library module: a bit synchronizer on a
level, an async FIFO with Gray pointers, a request/acknowledge handshake with held data, or
a reset synchronizer. The sys_clk domain holds only FIFO sides, the response credit counter and
registered stream outputs. Every top-level output is a
flop output; every asynchronous input enters a synchronizer first.

2. Clocks and reset
===================

=========  ==============  =================================================================
domain     target (ASAP7)  holds
=========  ==============  =================================================================
xtal_clk   300 MHz         timing generator, core, program memory, converter controller,
                           loader, port-input apply, event arbiter, xtal sides of crossings
conv_clk   300 MHz         SAR sequencer, conv side of the converter handshakes
sys_clk    500 MHz         sys sides of the five stream FIFOs, response credits
=========  ==============  =================================================================

The clocks are asynchronous to each other; no ratio is assumed.

Reset sequence
--------------

``reset_i`` (the RESET pin, active high, asynchronous) resets every domain at once. Release
is synchronous in each domain after ``SYNC_STAGES`` flops. conv and sys each raise a
*released* flag; both flags are synchronized into xtal_clk and only then does the xtal
reset release. After the xtal release the core stays held until a cfg RUN.

::

   reset_i     ‾‾‾‾‾‾‾‾‾‾‾‾\___________________________________________________
   conv_rst_n  ____________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾   SYNC_STAGES conv_clk
   sys_rst_n   _________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾   SYNC_STAGES sys_clk
   xtal_rst_n  ____________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾   after both flags reach xtal
   core        <------------------- held --------------------------------> | runs from 000H
   cfg RUN                                                            ^ accepted, applied at a boundary
   ale_o       ________________________________________________________________/‾\___/‾\__

A RESET pulse shorter than a clock period still resets every domain (assertion is
asynchronous). RESET must be high for at least 400 ps at the block's pin, more than the
library's minimum pulse width for its asynchronously reset flop (DFFASRHQNx1, up to 321 ps
at the slow corner); a narrower runt may clear some flops and not others and is outside
this specification. Such a pulse holds xtal_rst_n low from its rise until at least
2 x SYNC_STAGES + 1 xtal_clk edges after its fall: it clears the three reset synchronizers
and, through the xtal one, the two released-flag synchronizers, whose flags must cross again
before the release. While a domain is in reset its stream ready and valid outputs are low, so no
beat offered during RESET looks accepted. What RESET leaves: control state at reset values, configuration at its
defaults, every FIFO empty, every program memory word with its old or its new value, data
RAM not reset (as on the original). A program memory write in flight when RESET asserts (a
prog WRITE, a scrub write-back) is stored whole or not at all, and no other word changes; a
data RAM write in flight (an instruction's or an interrupt entry's, decoded at S23 or S24)
is stored whole or not at all, and no other byte changes (section 13, "Memories").

Core hold
---------

Inside xtal_clk the *core hold* is a synchronous reset of all firmware-visible state: CPU
registers, timer/counter, interrupt controller, port latches, converter controller. The
timing generator, loader, port-input apply, event arbiter and FIFOs keep running. HOLD takes
effect at the next instruction boundary, RUN at the next machine-cycle boundary; the core
then fetches from 000H. ALE pulses only while the core runs.

3. Parameters
=============

==================  =======  ==============================  ===============================
parameter           default  legal range (checked at elab)   meaning
==================  =======  ==============================  ===============================
EVT_DEPTH           16       power of two, 4..256            port_evt FIFO depth
T1_FILT_MAX         15       0..255                          largest accepted T1 filter length
SYNC_STAGES         2        2..4                            flops in every synchronizer
PORT_IN_DEPTH       4        power of two, 2..64             port_in FIFO depth
CFG_DEPTH           4        power of two, 2..8              cfg FIFO depth; at most 8 keeps
                                                             the 60 xtal_clk WRITE bound
                                                             (section 9)
PROG_DEPTH          8        power of two, 2..64             prog FIFO depth; from 8 the
                                                             full-rate load holds at sys_clk
                                                             5 ns (section 9)
RSP_DEPTH           16       power of two, 4..64             cfg_rsp FIFO depth, response
                                                             credits and completion queue;
                                                             from 8 the full-rate load holds
                                                             (section 9)
SAR_SAMPLE_CYCLES   4        1..16                           conv_clk cycles of sample/hold
SAR_STEP_CYCLES     4        SYNC_STAGES+1..16               conv_clk cycles per SAR step
==================  =======  ==============================  ===============================

4. Top-level ports
==================

Module ``bedrock_mcu``. Types are from ``bedrock_pkg``.

=========================  ===  ==============  ======  ============================================
port                       dir  width / type    domain  meaning
=========================  ===  ==============  ======  ============================================
xtal_clk_i                 in   1               \-      CPU clock; machine cycle = 30 periods
conv_clk_i                 in   1               \-      SAR sequencer clock
sys_clk_i                  in   1               \-      stream clock
reset_i                    in   1               async   RESET pin, active high
port_evt_valid_o           out  1               sys     event beat valid
port_evt_ready_i           in   1               sys     fabric accepts the event beat
port_evt_data_o            out  evt_beat_t      sys     {overflow, kind, index, data}
port_in_valid_i            in   1               sys     new port input levels valid
port_in_ready_o            out  1               sys     block accepts port_in
port_in_data_i             in   port_in_beat_t  sys     {P2, P1, P0} input levels
cfg_valid_i                in   1               sys     configuration request valid
cfg_ready_o                out  1               sys     block accepts cfg
cfg_data_i                 in   cfg_beat_t      sys     {command, reserved, t1_filt, p0_pullup}
cfg_rsp_valid_o            out  1               sys     response valid
cfg_rsp_ready_i            in   1               sys     fabric accepts the response
cfg_rsp_data_o             out  rsp_beat_t      sys     {source, status, command, held, cfg, addr}
prog_valid_i               in   1               sys     program word valid
prog_ready_o               out  1               sys     block accepts prog
prog_data_i                in   prog_beat_t     sys     {addr, data}
ale_o                      out  1               xtal    ALE: high in S0..S5 of every running cycle
prog_o                     out  1               xtal    PROG strobe of the expander, idle high
t0_i                       in   1               async   T0: test input and interrupt, active low
t1_i                       in   1               async   T1: test input and counter clock
p0_o, p1_o, p2_o           out  8 each          xtal    pad output value of P0, P1, P2
p0_oe_o, p1_oe_o, p2_oe_o  out  8 each          xtal    pad drive enable: 1 drives the pad low
                                                        (value 0), 0 releases it to its pull-up
p0_pullup_o                out  8               xtal    P0 pull-up enables (configured mask)
exp_data_i                 in   4               xtal    expander read nibble, synchronous to
                                                        xtal_clk
adc_channel_o              out  1               conv    analog input selected: 0 = AN0, 1 = AN1
adc_sample_o               out  1               conv    1 = sample/hold tracks the input
adc_trial_o                out  8               conv    trial code to the 256-resistor ladder
adc_comp_i                 in   1               async   comparator: 1 = input >= ladder voltage
=========================  ===  ==============  ======  ============================================

Pads: ``pN_o`` is the port value and ``pN_oe_o`` its drive enable. A 0 is driven low
(value 0, drive enable 1); a 1 is released to the pull-up (value 1, drive enable 0), except
during the strong pull-up pulse of P1 and P2 (value 1, drive enable 1; section 7, "Ports").
P20-P23 are released while an expander instruction reads.

5. Shared definitions
=====================

``rtl/bedrock_pkg.sv`` holds the widths, the state numbers of the machine cycle, the beat
structs and codes below, and ``decode_t``. ``rtl/bedrock_assert.svh`` defines ``ASSERT``,
``ASSUME`` and ``COVER`` (name, property, clock, active-low reset; disabled in reset, empty
under ``SYNTHESIS``) and ``ELAB_ASSERT`` (an elaboration-time parameter check).

Stream beats
------------

Bits are listed MSB first; each beat is the packed struct of the same name.

**port_evt** (``evt_beat_t``, 23 bits)

=====  ==========  ========================================================================
bits   field       meaning
=====  ==========  ========================================================================
22     overflow    1: at least one beat was dropped since the previous accepted beat
21:19  kind        0 OUTL, 1 ILLEGAL_OPCODE, 2 CONV_OVERRUN, 3 MEM_CORRECTED,
                   4 MEM_UNCORRECTABLE; 5..7 never sent
18:8   index       OUTL: port 0..2; ILLEGAL_OPCODE: opcode address; CONV_OVERRUN: channel;
                   MEM_CORRECTED, MEM_UNCORRECTABLE: address of the program word
7:0    data        OUTL: value written; ILLEGAL_OPCODE: the opcode; others: 0
=====  ==========  ========================================================================

**port_in** (``port_in_beat_t``, 24 bits): 23:16 P2 levels, 15:8 P1 levels, 7:0 P0 levels.

**cfg** (``cfg_beat_t``, 32 bits)

=====  ==========  ========================================================================
bits   field       meaning
=====  ==========  ========================================================================
31:28  command     1 WRITE, 2 READ, 3 HOLD, 4 RUN; any other value is refused (COMMAND)
27:16  reserved    must be zero, for every command (RESERVED)
15:8   t1_filt     T1 filter length, 0..T1_FILT_MAX (RANGE); used by WRITE only
7:0    p0_pullup   P0 pull-up enables, 1 = on; used by WRITE only
=====  ==========  ========================================================================

**prog** (``prog_beat_t``, 20 bits): 19 op (0 WRITE, 1 READ), 18:8 address, 7:0 data (WRITE:
the word; READ: ignored).

**cfg_rsp** (``rsp_beat_t``, 47 bits)

=====  ==========  ========================================================================
bits   field       meaning
=====  ==========  ========================================================================
46     source      0 cfg, 1 prog
45:43  status      0 OK, 1 RESERVED, 2 RANGE, 3 COMMAND, 4 NOT_HELD
42:39  command     the cfg command field as received; 0 for prog
38     held        1 while the core is held, as it stands when the response is released
37     mem_error   1 from an uncorrectable program word fetch until the next RUN (sticky)
36:21  cfg         {t1_filt, p0_pullup} as the requests up to this one leave it
20:10  addr        prog: the beat's address; cfg: 0
9:2    rdata       prog READ with status OK: the word, corrected (for an uncorrectable
                   word: its data bits as stored); otherwise 0
1:0    ecc         prog READ with status OK: 0 clean, 1 corrected, 2 uncorrectable;
                   otherwise 0
=====  ==========  ========================================================================

Configuration defaults: ``t1_filt = 0`` (filter off), ``p0_pullup = FFH``.

6. Machine cycle
================

The timing generator counts states S0..S29 of ``xtal_clk`` from the xtal reset release,
whether the core runs or not. The *boundary* is the xtal_clk edge that ends S29; the
boundary strobe is high during S29. "At Sn" below means "registered on the edge that ends
Sn"; the new value is seen from Sn+1. A two-cycle instruction's cycles are C1 and C2.

This table is the contract between the core, the reference model and the testbench.

========  =====  ==========================================================================
state     cycle  what happens
========  =====  ==========================================================================
S29       any    boundary: port_in levels (one beat), configuration (WRITE), core hold
                 release (RUN), CRR update and converter start (window boundary) are all
                 registered here and seen from S0 of the next cycle
S0..S5    any    ``ale_o`` high (running only); ALE rises at the start of S0
S1..S2    C1     opcode read at PC (internal: the memory's port register takes the request
                 at S1, the memory reads at S2)
S1..S2    C2     read of the second byte of a two-byte instruction, or of the JMPP/MOVP
                 table byte (internal, as in C1)
S3        C1,C2  SECDED check and correction of the word read (the memory's output), in its
                 own step; PC advances by one (C1, and C2 of a two-byte instruction)
S10       C1,C2  a corrected word is written back to program memory (the port is otherwise
                 free); MEM_CORRECTED or MEM_UNCORRECTABLE {address} raised (pulse in S11)
S18       C2     MOVD A,Pp: A = {0000, ``exp_data_i``} (read at S18)
S20       any    T0 (after its synchronizer) and T1 (after synchronizer and filter) sampled;
                 timer prescaler and counter tick; FF to 00 sets TF and the timer pending
                 latch
S14       C1     expander instruction: P23:P20 show {code, port} (code: 00 read, 01 write,
                 10 OR, 11 AND; port P4..P7 as 0..3)
S19       C1     expander: ``prog_o`` falls (command set up 5 xtal_clk before)
S20       C2     expander: ``prog_o`` rises
S23       last   CALL, and E2 of an interrupt entry: the stack's low byte, PC[7:0], is
                 written to data RAM (in the array from the edge that ends S25)
S24       last   port pins change (OUTL) and the instruction's event (OUTL or
                 ILLEGAL_OPCODE) is raised; results written (A, C, AC, RAM, T). A pulse
                 raised at S24 (event valid, SEL AN) is high for the one clock S25. A P1
                 or P2 latch bit that goes from 0 to 1 starts its strong pull-up pulse.
                 The RAM byte (for CALL and an entry, the stack's high byte) is in the
                 array from the edge that ends S26: it goes through the write stage of
                 section 13, "Memories"; the next RAM read is at S5 of a later cycle
S27       last   interrupt decision and hold decision for the next instruction
S29       C1     expander: P23:P20 show A[3:0] (MOVD Pp,A, ANLD, ORLD) or are released
                 (MOVD A,Pp: value 1, drive enable 0); the command was held 10 xtal_clk
                 after PROG's fall
S29       C2     expander: P23:P20 return to the P2 latch (write data held 9 xtal_clk
                 after PROG's rise); strong pull-up pulse on the returning bits that were
                 driven low
========  =====  ==========================================================================

"last" is the instruction's last machine cycle (C1 of a one-cycle instruction). Conditional
jumps test their condition with the values sampled at S20 of C1 (T0, T1) or as they stand
after S20 of C1 (TF, and A or C, which the jump does not change). IN A,Pp reads the input
levels and the latch in C2. RAD reads CRR in C2. MOV A,T reads T as it stands after S20.
MOV T,A writes T at S24, after that cycle's tick. The internal states of fetch and execute
are the core's own; only the states in this table are observable.

Expander sequence (MOVD, ANLD, ORLD; [MCS48], expander port instructions). The order is
the MCS-48 one (command, PROG falls, data, PROG rises, release) with every setup and hold a
whole number of xtal_clk, so that an expander clocked asynchronously to xtal_clk can
synchronize PROG and still find the bus stable::

   edge ending  C1 S14      C1 S19        C1 S29          C2 S18   C2 S20         C2 S29
   prog_o       ‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\______________________________________/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   P23:P20      latch  | {code,port}         | write: A[3:0]; read: released | latch
   exp_data_i                                                   ^ sampled (MOVD A,Pp)

==================================================  ===========  =========================
interval                                            xtal_clk     edges
==================================================  ===========  =========================
command set up before PROG falls                    5            C1 S14 to C1 S19
command held after PROG falls                       10           C1 S19 to C1 S29
read: bus released before the sample                19           C1 S29 to C2 S18
read: sample after PROG falls                       29           C1 S19 to C2 S18
PROG low                                            31           C1 S19 to C2 S20
write data set up before PROG rises                 21           C1 S29 to C2 S20
write data held after PROG rises                    9            C2 S20 to C2 S29
read: bus released after PROG rises                 9            C2 S20 to C2 S29
==================================================  ===========  =========================

An expander that reads must drive P23:P20 only between the MCU's release (C1 S29) and its
return (C2 S29), with the data stable at the C2 S18 sample. The P2 latch itself is not
changed by expander instructions.

7. Execution rules
==================

PC and program memory
  PC is 11 bits and wraps from 7FFH to 000H. JMP and CALL load PC = {opcode[7:5], byte 2}.
  Conditional jumps and DJNZ load PC[7:0] = byte 2 and keep PC[10:8] of the address of byte
  2 (so a jump whose byte 2 sits at a page's last address stays in that page, and one whose
  opcode sits there jumps in the next page). JMPP @A loads PC[7:0] from program memory at
  {page, A}, and MOVP A,@A reads A from {page, A}, where page is PC[10:8] of the address
  following the opcode ([MCS48], JMPP and MOVP).

Data RAM and stack
  64 x 8, not reset. R0-R7 are RAM 0-7. @R0/@R1 use bits 5:0 of R0/R1. SP is 3 bits, reset to
  0. CALL and interrupt entry write RAM[8+2*SP] = PC[7:0], RAM[9+2*SP] = {00000, PC[10:8]},
  then SP = SP+1 (mod 8: a ninth level overwrites the first). RET and RETI set SP = SP-1,
  then PC = {RAM[9+2*SP][2:0], RAM[8+2*SP]}. Only the PC is saved ([8022D], "System
  przerwań").

Flags
  C and AC. ADD and ADDC set C (carry out of bit 7) and AC (carry out of bit 3). RLC and RRC
  rotate through C. CLR C, CPL C. DA A (below). No other instruction changes C or AC; INC A
  and DEC A change no flag. Both reset to 0, and A to 00H (RESET and core hold).

DA A ([MCS48], DA A)
  Step 1: if A[3:0] > 9 or AC = 1, A = A + 06H; a carry out of bit 7 here sets C.
  Step 2: if A[7:4] > 9 or C = 1, A = A + 60H and C = 1, else C = 0. AC is unchanged.

Timer/counter
  T is 8 bits, reset to 0, stopped. STRT T: timer mode, prescaler cleared; the 5-bit
  prescaler counts at every S20, and T counts when it wraps from 31 to 0 (once every 32
  machine cycles). STRT CNT: counter mode; T counts at an S20 tick if the fall strobe was high in
  any clock from S21 of the previous cycle through that S20 (at most one count per machine
  cycle); falls are collected only in counter mode, from the clock of the STRT CNT that enters it (S24) on, so the first tick after that STRT CNT ignores a fall in S21..S23 of its cycle (a STRT CNT while already counting changes nothing), and STRT T and STOP TCNT
  discard them. STOP TCNT stops both and keeps the prescaler. STRT T and STRT CNT leave T
  and TF alone. T from FFH to 00H sets TF and, one xtal_clk later, the timer pending latch
  (both before the S27 decision). MOV T,A at S24 wins over a tick in the same clock. JTF
  tests TF at S23 of C1 and clears it then; an overflow at S20 of C2 sets TF again.

Interrupts ([8022D], "System przerwań"; [MCS48], interrupts)
  Sources: T0 low (level, as sampled at S20; priority, vector 3) and the timer pending
  latch (vector 7). EN I / DIS I enable the T0 source, EN TCNTI / DIS TCNTI the timer source;
  DIS TCNTI also clears the pending latch. EN I, DIS I, EN TCNTI, DIS TCNTI, STRT T, STRT
  CNT, STOP TCNT and MOV T,A act at S24, after that cycle's S20 tick; so DIS TCNTI clears a
  pending latch set at that S20. No instruction pulse comes during an interrupt entry. At S27 of every instruction's last cycle the
  controller decides, using the S20 samples of that cycle and the enables as that
  instruction leaves them (so EN I in the instruction itself counts): if not in service and
  T0 is low and enabled, enter vector 3; else if not in service and the pending latch is set
  and enabled, enter vector 7 and clear the latch. Entry is a two-machine-cycle hardware
  CALL that pushes the PC of the next instruction; it is not an instruction fetch, raises no
  event, and sets *in service*. RETI clears in service, so a T0 still low at RETI enters
  again at RETI's own decision. Entry is never between C1 and C2. T0 and the timer at the
  same decision: T0 is taken, the timer latch stays pending and is taken after RETI if still
  enabled. The reference documents do not give the state of the decision; S27 and the
  enable rule are this block's definition, shared by the model. After reset and core hold
  both sources are disabled, nothing is in service and the pending latch is clear
  ([MCS48]: interrupts are disabled by reset).

T0/T1 conditioning
  T0 and T1 each pass a ``SYNC_STAGES`` bit synchronizer (reset value 1). The filtered T1
  is a flop that resets to 1. With length L = 0 or 1 (from the configuration) it takes the
  synchronized T1 on every xtal_clk edge. With L >= 2 it takes a new level on the edge at
  which the synchronized T1 shows that level for the L-th consecutive sample; a shorter run
  leaves it unchanged (a pulse of L-1 samples is ignored, one of L passes). A level that
  stays therefore reaches the filtered T1 max(L,1) xtal_clk edges after it appears on the
  synchronized T1 (SYNC_STAGES + max(L,1) edges after the pin). A new length counts the run
  already in progress (one already at least as long passes with its next sample). The fall
  strobe is high in the first clock in which the filtered T1 is 0; the counter's edge
  detector works on it.

Ports
  Latches P0, P1, P2 reset to FFH. OUTL Pp,A writes the latch and the pins at S24 of C2 and
  raises OUTL {port, value}. IN A,Pp: A = input level AND latch (quasi-bidirectional). The
  input levels come from port_in and reset to FFH. P0 is open-drain with its configured
  pull-ups ([8022D], "Port P0"). P1 and P2 are quasi-bidirectional as on the 8021/8048: on
  every bit whose pad goes from driven low to its latch value 1 (an OUTL that changes the
  latch bit from 0 to 1, at S24 of C2; or, at S29 of C2 of an expander instruction, a P20-P23
  bit whose latch is 1 and that was driven low in the data phase) the pad drives value 1
  with drive enable 1 for ``STRONG_PULLUP_CLKS`` = 6 xtal_clk from that edge, then is
  released to its pull-up. An OUTL that writes 1 over 1, the end of a read (the lines were
  released), the hold and RESET start no pulse. The reference documents at hand give no
  figure for the 8022's pulse: 6 xtal_clk is one fifth of a machine cycle, the length this
  block defines.

Converter commands
  SEL AN0/AN1 hand the channel to the converter controller at S24; RAD reads CRR in C2.

Illegal opcodes
  A removed or undefined opcode runs as a one-cycle NOP, PC + 1 (a removed two-byte
  instruction's second byte is then fetched as an opcode) and raises ILLEGAL_OPCODE
  {address, opcode} at S24.

Hold
  A hold request is taken at S27 of an instruction's last cycle (an interrupt entry counts
  as an instruction; its second cycle is its last); from S0 of the next cycle the core is
  held. While held, the hold request is sampled at S28 and the core runs from the next S0,
  fetching 000H in C1. ``held_o`` is registered at S28 and gives the held state of the cycle
  that starts at the next boundary; the timing generator's ``run_i`` is ``!held_o``, so ALE
  pulses in exactly the cycles the core runs. A RUN whose request falls in S29 is taken one
  boundary later. A hold and an interrupt entry decided at the same S27: the hold wins and no
  entry is made. The T0/T1 synchronizers and the T1 filter are not cleared by the hold; they
  follow the pins.

8. Opcode table
===============

Sources, per row: [8022S] = the [MCS48] *8022 Instruction Set Summary* page (mnemonic and
hexadecimal opcode columns; only the left-hand column is legible in the OCR copy, bytes and
cycles are not); [BOWEN] = the 8022 summary, whose legible rows are ADD A,Rr to ADDC A,@Ri
(opcode, carry column, cycles); [BOWEN21] = the 8021 summary, rows ADD A,Rr to ANL A,#data,
used for the 8022 because it keeps the 8021's arithmetic unit, registers and machine cycle
([8022D], the units shared with the 8021; its ADD and ADDC rows agree with [BOWEN]); [MCS48]
JNI, JNT0, JNT1, JNZ = the instruction descriptions in its chapter "Instruction Set"
("2-cycle instruction"; JNI is marked not in the 8021 or 8022); [UZ80AS] = opcodes and
operand bytes (every row's byte count), no cycles.

``flags`` are the PSW flags the instruction changes (C carry, AC auxiliary carry; a dash:
none). "(C)" after a source: its carry column agrees with the row (no legible source shows
AC). "not confirmed": no legible text gives the cycle count; the row keeps the MCS-48 count
of the 8048 instruction the 8022 keeps (RETI as RETR, SEL AN as the one-byte selects, RAD as
IN) and the known-issues list carries it. No legible source contradicts a cycle count, a byte
count or the legality of an opcode in this table.

================  =========  =====  ======  =====  ============================  ===========================
mnemonic          opcodes    bytes  cycles  flags  opcode confirmed by           cycles (flags) confirmed by
================  =========  =====  ======  =====  ============================  ===========================
NOP               00         1      1       \-     [UZ80AS]                      not confirmed
ADD A,Rr          68-6F      1      1       C, AC  [8022S], [BOWEN], [UZ80AS]    [BOWEN] (C)
ADD A,@Ri         60-61      1      1       C, AC  [8022S], [BOWEN], [UZ80AS]    [BOWEN] (C)
ADD A,#data       03         2      2       C, AC  [8022S], [BOWEN], [UZ80AS]    [BOWEN] (C)
ADDC A,Rr         78-7F      1      1       C, AC  [8022S], [BOWEN], [UZ80AS]    [BOWEN] (C)
ADDC A,@Ri        70-71      1      1       C, AC  [8022S], [BOWEN], [UZ80AS]    [BOWEN] (C)
ADDC A,#data      13         2      2       C, AC  [8022S], [BOWEN21], [UZ80AS]  [BOWEN21] (C)
ANL A,Rr          58-5F      1      1       \-     [8022S], [BOWEN21], [UZ80AS]  [BOWEN21] (C)
ANL A,@Ri         50-51      1      1       \-     [8022S], [BOWEN21], [UZ80AS]  [BOWEN21] (C)
ANL A,#data       53         2      2       \-     [8022S], [BOWEN21], [UZ80AS]  [BOWEN21] (C)
ORL A,Rr          48-4F      1      1       \-     [8022S], [UZ80AS]             not confirmed
ORL A,@Ri         40-41      1      1       \-     [8022S], [UZ80AS]             not confirmed
ORL A,#data       43         2      2       \-     [8022S], [UZ80AS]             not confirmed
XRL A,Rr          D8-DF      1      1       \-     [8022S], [UZ80AS]             not confirmed
XRL A,@Ri         D0-D1      1      1       \-     [UZ80AS]                      not confirmed
XRL A,#data       D3         2      2       \-     [UZ80AS]                      not confirmed
INC A             17         1      1       \-     [8022S], [UZ80AS]             not confirmed
DEC A             07         1      1       \-     [8022S], [UZ80AS]             not confirmed
CLR A             27         1      1       \-     [8022S], [UZ80AS]             not confirmed
CPL A             37         1      1       \-     [8022S], [UZ80AS]             not confirmed
DA A              57         1      1       C      [8022S], [UZ80AS]             not confirmed
SWAP A            47         1      1       \-     [8022S], [UZ80AS]             not confirmed
RL A              E7         1      1       \-     [8022S], [UZ80AS]             not confirmed
RLC A             F7         1      1       C      [8022S], [UZ80AS]             not confirmed
RR A              77         1      1       \-     [8022S], [UZ80AS]             not confirmed
RRC A             67         1      1       C      [8022S], [UZ80AS]             not confirmed
IN A,P0           08         1      2       \-     [8022S], [UZ80AS]             not confirmed
IN A,P1 / P2      09, 0A     1      2       \-     [8022S], [UZ80AS]             not confirmed
OUTL P0,A         90         1      2       \-     [8022S], [UZ80AS]             not confirmed
OUTL P1,A / P2,A  39, 3A     1      2       \-     [8022S], [UZ80AS]             not confirmed
MOVD A,Pp         0C-0F      1      2       \-     [8022S], [UZ80AS]             not confirmed
MOVD Pp,A         3C-3F      1      2       \-     [8022S], [UZ80AS]             not confirmed
ANLD Pp,A         9C-9F      1      2       \-     [8022S], [UZ80AS]             not confirmed
ORLD Pp,A         8C-8F      1      2       \-     [8022S], [UZ80AS]             not confirmed
INC Rr            18-1F      1      1       \-     [UZ80AS]                      not confirmed
INC @Ri           10-11      1      1       \-     [UZ80AS]                      not confirmed
JMP addr          04,24..E4  2      2       \-     [UZ80AS]                      not confirmed
JMPP @A           B3         1      2       \-     [UZ80AS]                      not confirmed
DJNZ Rr,addr      E8-EF      2      2       \-     [UZ80AS]                      not confirmed
JC addr           F6         2      2       \-     [UZ80AS]                      not confirmed
JNC addr          E6         2      2       \-     [UZ80AS]                      not confirmed
JZ addr           C6         2      2       \-     [UZ80AS]                      not confirmed
JNZ addr          96         2      2       \-     [UZ80AS]                      [MCS48] JNZ
JT0 addr          36         2      2       \-     [UZ80AS]                      not confirmed
JNT0 addr         26         2      2       \-     [UZ80AS]                      [MCS48] JNT0
JT1 addr          56         2      2       \-     [UZ80AS]                      not confirmed
JNT1 addr         46         2      2       \-     [UZ80AS]                      [MCS48] JNT1
JTF addr          16         2      2       \-     [UZ80AS]                      not confirmed
CALL addr         14,34..F4  2      2       \-     [UZ80AS]                      not confirmed
RET               83         1      2       \-     [UZ80AS]                      not confirmed
RETI              93         1      2       \-     [UZ80AS]                      not confirmed
CLR C             97         1      1       C      [UZ80AS]                      not confirmed
CPL C             A7         1      1       C      [UZ80AS]                      not confirmed
MOV A,Rr          F8-FF      1      1       \-     [UZ80AS]                      not confirmed
MOV A,@Ri         F0-F1      1      1       \-     [UZ80AS]                      not confirmed
MOV A,#data       23         2      2       \-     [UZ80AS]                      not confirmed
MOV Rr,A          A8-AF      1      1       \-     [UZ80AS]                      not confirmed
MOV @Ri,A         A0-A1      1      1       \-     [UZ80AS]                      not confirmed
MOV Rr,#data      B8-BF      2      2       \-     [UZ80AS]                      not confirmed
MOV @Ri,#data     B0-B1      2      2       \-     [UZ80AS]                      not confirmed
XCH A,Rr          28-2F      1      1       \-     [UZ80AS]                      not confirmed
XCH A,@Ri         20-21      1      1       \-     [UZ80AS]                      not confirmed
XCHD A,@Ri        30-31      1      1       \-     [UZ80AS]                      not confirmed
MOVP A,@A         A3         1      2       \-     [UZ80AS]                      not confirmed
MOV A,T           42         1      1       \-     [UZ80AS]                      not confirmed
MOV T,A           62         1      1       \-     [UZ80AS]                      not confirmed
STRT T            55         1      1       \-     [UZ80AS]                      not confirmed
STRT CNT          45         1      1       \-     [UZ80AS]                      not confirmed
STOP TCNT         65         1      1       \-     [UZ80AS]                      not confirmed
EN I              05         1      1       \-     [UZ80AS]                      not confirmed
DIS I             15         1      1       \-     [UZ80AS]                      not confirmed
EN TCNTI          25         1      1       \-     [UZ80AS]                      not confirmed
DIS TCNTI         35         1      1       \-     [UZ80AS]                      not confirmed
SEL AN0           85         1      1       \-     [UZ80AS]                      not confirmed
SEL AN1           95         1      1       \-     [UZ80AS]                      not confirmed
RAD               80         1      2       \-     [UZ80AS]                      not confirmed
================  =========  =====  ======  =====  ============================  ===========================

All other opcodes are illegal (1 byte, 1 cycle, ILLEGAL_OPCODE): the removed 8048
instructions of [8022D] "Lista rozkazów" (among them 02 OUTL BUS, 12/32/../F2 JBb, 75 ENT0
CLK, 76 JF1, 81 MOVX, 86 JNI, 88-8A ORL BUS/Pp,#, 91 MOVX, 98-9A ANL BUS/Pp,#, A5/B5
CLR/CPL F1, B6 JF0, C5/D5 SEL RB, C7/D7 PSW moves, C8-CF DEC Rr, E3 MOVP3, E5/F5 SEL MB) and
the opcodes no MCS-48 map defines (01, 06, 0B, 22, 33, 38, 3B, 63, 66, 73, 82, 87, 8B, 9B,
A2, A6, B7, C0-C3, D6, E0-E2, F3).

Opcode map (rows: high nibble, columns: low nibble; ``--`` illegal)::

       0     1     2     3     4     5     6     7     8     9     A     B     C     D     E     F
   0  NOP   --    --    ADD#  JMP0  ENI   --    DECA  INP0  INP1  INP2  --    MVDA4 MVDA5 MVDA6 MVDA7
   1  INC@0 INC@1 --    ADC#  CAL0  DISI  JTF   INCA  INCR0 ..                                INCR7
   2  XCH@0 XCH@1 --    MOVA# JMP1  ENTC  JNT0  CLRA  XCHR0 ..                                XCHR7
   3  XCD@0 XCD@1 --    --    CAL1  DISTC JT0   CPLA  --    OUTP1 OUTP2 --    MVD4A MVD5A MVD6A MVD7A
   4  ORL@0 ORL@1 MOVAT ORL#  JMP2  STCNT JNT1  SWAP  ORLR0 ..                                ORLR7
   5  ANL@0 ANL@1 --    ANL#  CAL2  STRTT JT1   DAA   ANLR0 ..                                ANLR7
   6  ADD@0 ADD@1 MOVTA --    JMP3  STOP  --    RRCA  ADDR0 ..                                ADDR7
   7  ADC@0 ADC@1 --    --    CAL3  --    --    RRA   ADCR0 ..                                ADCR7
   8  RAD   --    --    RET   JMP4  SELA0 --    --    --    --    --    --    ORLD4 ORLD5 ORLD6 ORLD7
   9  OUTP0 --    --    RETI  CAL4  SELA1 JNZ   CLRC  --    --    --    --    ANLD4 ANLD5 ANLD6 ANLD7
   A  MOV@0A MOV@1A --  MOVP  JMP5  --    --    CPLC  MOVR0A ..                               MOVR7A
   B  MOV@0# MOV@1# --  JMPP  CAL5  --    --    --    MOVR0# ..                               MOVR7#
   C  --    --    --    --    JMP6  --    JZ    --    --    ..                                --
   D  XRL@0 XRL@1 --    XRL#  CAL6  --    --    --    XRLR0 ..                                XRLR7
   E  --    --    --    --    JMP7  --    JNC   RLA   DJNZ0 ..                                DJNZ7
   F  MOVA@0 MOVA@1 --  --    CAL7  --    JC    RLCA  MOVAR0 ..                               MOVAR7

``decode_t`` fields per opcode: ``op`` (class), ``src`` (operand: none, Rr, @Ri, #data),
``alu`` (ALU operation; ALU_PASS for moves), ``cond`` (conditional jumps), ``reg_idx``
(opcode[2:0]), ``port`` (IN/OUTL 0..2, expander P4..P7 as 0..3 = opcode[1:0], SEL AN
channel in bit 0), ``bytes``, ``cycles``, ``illegal``. For an illegal opcode: op =
OP_ILLEGAL, bytes = 1, cycles = 1, illegal = 1, the other fields zero (SRC_NONE, ALU_PASS,
COND_NONE, reg_idx 0, port 0). For a legal opcode, fields that the class does not use are
zero as well, except ``reg_idx`` which is always opcode[2:0]. The class, operand and ALU
assignment:

+-------------------+----------------------------------------------------+-----------------------+
| op                | instructions                                       | src / alu / cond      |
+===================+====================================================+=======================+
| OP_NOP            | NOP                                                | \-                    |
+-------------------+----------------------------------------------------+-----------------------+
| OP_ALU            | ADD, ADDC, ANL, ORL, XRL A,<Rr, @Ri, #data>        | REG/IND/IMM; ALU_ADD, |
|                   |                                                    | ALU_ADDC, ALU_ANL,    |
|                   |                                                    | ALU_ORL, ALU_XRL      |
+-------------------+----------------------------------------------------+-----------------------+
| OP_ACC            | INC A, DEC A, CLR A, CPL A, DA A, SWAP A, RL A,    | ALU_INC, ALU_DEC,     |
|                   | RLC A, RR A, RRC A, CLR C, CPL C                   | ALU_CLR, ALU_CPL,     |
|                   |                                                    | ALU_DA, ALU_SWAP,     |
|                   |                                                    | ALU_RL, ALU_RLC,      |
|                   |                                                    | ALU_RR, ALU_RRC,      |
|                   |                                                    | ALU_CLRC, ALU_CPLC    |
+-------------------+----------------------------------------------------+-----------------------+
| OP_MOV_A          | MOV A,<Rr, @Ri, #data>                             | REG/IND/IMM; PASS     |
+-------------------+----------------------------------------------------+-----------------------+
| OP_MOV_TO_REG     | MOV Rr,A / MOV @Ri,A                               | REG/IND (destination) |
+-------------------+----------------------------------------------------+-----------------------+
| OP_MOV_IMM_TO_REG | MOV Rr,#data / MOV @Ri,#data                       | REG/IND (destination) |
+-------------------+----------------------------------------------------+-----------------------+
| OP_XCH            | XCH A,Rr / XCH A,@Ri                               | REG/IND               |
+-------------------+----------------------------------------------------+-----------------------+
| OP_XCHD           | XCHD A,@Ri                                         | IND                   |
+-------------------+----------------------------------------------------+-----------------------+
| OP_INC_REG        | INC Rr / INC @Ri                                   | REG/IND               |
+-------------------+----------------------------------------------------+-----------------------+
| OP_DJNZ           | DJNZ Rr,addr                                       | REG                   |
+-------------------+----------------------------------------------------+-----------------------+
| OP_JCC            | JC, JNC, JZ, JNZ, JT0, JNT0, JT1, JNT1, JTF        | COND_C .. COND_TF     |
+-------------------+----------------------------------------------------+-----------------------+
| OP_IN, OP_OUTL    | IN A,Pp / OUTL Pp,A                                | port 0..2             |
+-------------------+----------------------------------------------------+-----------------------+
| OP_MOVD_A_P,      | MOVD A,Pp / MOVD Pp,A / ANLD Pp,A / ORLD Pp,A      | port = opcode[1:0]    |
| OP_MOVD_P_A,      |                                                    |                       |
| OP_ANLD, OP_ORLD  |                                                    |                       |
+-------------------+----------------------------------------------------+-----------------------+
| OP_SEL_AN         | SEL AN0 / SEL AN1                                  | port = channel        |
+-------------------+----------------------------------------------------+-----------------------+
| others            | one class per mnemonic (OP_JMP, OP_CALL, OP_JMPP,  | \-                    |
|                   | OP_RET, OP_RETI, OP_MOVP, OP_EN_I, OP_DIS_I,       |                       |
|                   | OP_EN_TCNTI, OP_DIS_TCNTI, OP_MOV_A_T, OP_MOV_T_A, |                       |
|                   | OP_STRT_CNT, OP_STRT_T, OP_STOP_TCNT, OP_RAD)      |                       |
+-------------------+----------------------------------------------------+-----------------------+

9. Streams, loader and events
=============================

Response credits (sys_clk)
  ``bedrock_rsp_credit`` counts the credits in use: the requests accepted on cfg and prog
  whose responses have not yet been taken from cfg_rsp (0..``RSP_DEPTH``). ``cfg_ready_o``
  and ``prog_ready_o`` are its flops. At every sys_clk edge it sets them for the next clock
  from the count after that edge (the edge's acceptances and its response taken included)
  and from each FIFO's room after that edge (``wr_ready_next_o`` of the async FIFO, the value
  its ``wr_ready_o`` takes):

  ==============  ==========================================================================
  free credits    ready in the next clock
  ==============  ==========================================================================
  2 or more       each stream whose FIFO has room
  1 (the last)    one stream only, among those whose FIFO has room: the one still waiting
                  (valid high and not accepted at this edge); if both or neither wait, the
                  one not accepted last (turns)
  0               neither
  ==============  ==========================================================================

  So a stream is never ready into a full FIFO and the count never exceeds ``RSP_DEPTH``.
  A response taken at a sys_clk edge frees its credit at that edge; a request can use it at
  the next edge.

  Every request in flight holds one credit until its response leaves cfg_rsp: in the cfg or
  prog FIFO, in the loader, in the completion queue, or as a response in the cfg_rsp FIFO.
  The completion queue (``RSP_DEPTH`` entries) therefore never overflows, and the response
  FIFO always has room when the loader writes it: a read of cfg_rsp frees its slot on the
  write side SYNC_STAGES + 1 xtal_clk edges after the read, while the request that reuses the
  credit reaches the response FIFO no earlier than SYNC_STAGES + 5 xtal_clk edges after its
  acceptance (table below). Back-pressure on cfg_rsp stops new acceptance instead of stalling
  requests already accepted.

cfg and prog (loader)
  The loader takes at most one request per xtal_clk (edge P: the request leaves the FIFO's
  output register for the take register) and never waits inside one:

  * cfg is popped whenever a cfg beat is there.
  * prog is popped when a beat is there and no HOLD or RUN is unanswered (none in the take
    register or the hold queue). A prog beat that reaches the loader after a HOLD was taken
    waits in its FIFO until the core is held and is never refused, while cfg requests keep
    being taken. A HOLD and a prog beat that reach the FIFO outputs together are ordered by
    the round robin.
  * When both can be popped they take turns (round robin). The order between the streams is
    otherwise not defined; the fabric waits for the HOLD response before a load and for the
    last prog response before RUN.

  Every request is checked at P + 1 and written at the tail of the completion queue with
  the response fields known then, and one of three waits: none, boundary or event. Responses
  leave from the head, in request order, one per xtal_clk once the head's wait is over; a
  waiting response keeps later ones behind it while their requests still take effect.

  ==========  ==================================================  ========================
  request     effect                                              response complete
  ==========  ==================================================  ========================
  WRITE       checked (COMMAND, then RESERVED, then RANGE); if    at the first boundary
              OK both fields into the stage register at P + 1;    edge after P + 1;
              ``cfg_o`` takes the stage register at every         cfg = its own fields
              boundary edge
  READ        none                                                P + 1; cfg = the stage
                                                                  register
  HOLD        into the hold queue at P + 1; when it acts, the     when ``held_i`` = 1 is
              hold request rises                                  seen after it acted
  RUN         into the hold queue at P + 1; when it acts, the     when ``held_i`` = 0 is
              hold request falls and the sticky memory-error      seen after it acted
              flag clears
  refused     COMMAND, RESERVED or RANGE: nothing changes         P + 1; cfg = the stage
                                                                  register
  prog WRITE  held (``held_i`` and the hold request both 1 at     P + 1: OK, or NOT_HELD
              P + 1): the data byte encoded (section 11) and      and memory unchanged
              driven at P + 1, taken by the memory's port
              register at P + 2, the word stored at P + 3
  prog READ   held: port register at P + 2, read at P + 3, the    held: P + 4, rdata = the
              memory's output decoded (``bedrock_ecc_dec``) in    corrected byte, ecc = its
              its own step into the completion queue at P + 4;    status; else P + 1,
              no write-back, no event                             NOT_HELD
  ==========  ==================================================  ========================

  The stage register holds the fields of the last accepted WRITE (the defaults after
  RESET). WRITEs staged before one boundary therefore take effect together there, the last
  one's fields winning, each with its own response; ``cfg_o`` changes only on a boundary
  edge, both fields at once. Every response's cfg field is the configuration the requests up
  to it leave: a WRITE's own fields, or for any other request the stage register when it was
  checked (prog requests included). A response's held and mem_error fields are sampled when
  it is released: ``held_i`` and the sticky flag as they stand then.

  Hold sequencer. HOLD and RUN act one after the other in request order, from the hold
  queue (``RSP_DEPTH`` entries of operation and completion-queue slot). The head acts when
  no prog request taken before it is still in the take register or in the memory unit, at
  the earliest on the edge after it became the head (P + 2 for a request that finds the
  queue empty); a HOLD sets the hold request and a RUN clears it on that edge. A RUN also
  waits until the core has been held since the last memory error. Once it has acted, its
  event is awaited (HOLD: held, RUN: running), then its entry in the completion queue is
  marked complete and the next one may act. HOLD immediately followed by RUN
  therefore holds the core once, then releases it. Neither blocks later WRITEs and READs.

  Memory error. ``mem_error_i``, the core's one-clock pulse on an uncorrectable fetch
  (section 11), raises the hold request at the next edge as a HOLD does, without a response
  of its own, and sets the sticky flag, which every response carries until a RUN acts. A
  RUN does not act before the core has been held after the error, so the core always passes
  through held and RUN restarts the firmware at 000H.

  Timing from the pop, in xtal_clk edges (response register ``rsp_o`` at C + 1 and the
  response in the cfg_rsp FIFO at C + 2 for a response complete at C, if it is the head)::

     edge            P-1          P             P+1              P+2            P+3
     rd_valid_o      _/‾‾‾‾‾‾‾‾‾‾‾\______
     take register                |<- request ->|
     check, stage                               | WRITE staged, entry written, HOLD/RUN
                                                | queued, prog memory port driven
     READ, refused,                             | complete
     prog WRITE
     rsp_o                                                       |<-- released -->|
     cfg_rsp FIFO                                                                 | written

  RESET clears the stage and configuration registers, the take register, the hold queue,
  the memory unit and the completion queue at once; the configuration returns to its
  defaults whole, a memory word is written at one edge or not at all (section 13,
  "Memories"), and no response is left half-pushed. A prog WRITE's word is stored at P + 3,
  no later than the edge that writes its OK response into the cfg_rsp FIFO (P + 3 when it
  is the head), so a WRITE whose response the fabric has seen is stored.

WRITE latency budget
  Requirement: every WRITE accepted on cfg (valid and ready at a sys_clk edge) is in effect
  (``cfg_o`` changed) within 60 xtal_clk, whatever was sent before it and whatever
  back-pressure cfg_rsp sees. Worst case, counted in xtal_clk edges from the acceptance, for
  the last WRITE of a burst of CFG_DEPTH + 2 (it is accepted only when the FIFO has room,
  so at most CFG_DEPTH - 1 beats are ahead of it), with HOLD, RUN and READ among the beats
  ahead, prog traffic alongside and cfg_rsp stalled:

  +---------------------------------------------------------------+-------------+-----------+
  | step                                                          | edges       | defaults  |
  +===============================================================+=============+===========+
  | write pointer through the synchronizer: the beat and all      | SYNC_STAGES | 2         |
  | earlier ones visible to the read side (the first xtal_clk     |             |           |
  | edge within one xtal_clk of the acceptance)                   |             |           |
  +---------------------------------------------------------------+-------------+-----------+
  | the CFG_DEPTH - 1 beats ahead and this one leave the output   | 1 + 2 x     | 9         |
  | register: the register holds a beat from the next edge, and   | CFG_DEPTH   |           |
  | one cfg beat is popped at least every second edge (round      |             |           |
  | robin with prog; no cfg request ever waits in the loader:     |             |           |
  | HOLD, RUN, READ take one pop each)                            |             |           |
  +---------------------------------------------------------------+-------------+-----------+
  | checked and staged                                            | 1           | 1         |
  +---------------------------------------------------------------+-------------+-----------+
  | first boundary edge after the staging                         | at most 30  | 30        |
  +---------------------------------------------------------------+-------------+-----------+

  Sum: SYNC_STAGES + 32 + 2 x CFG_DEPTH = 42 xtal_clk at the defaults; 50 at CFG_DEPTH = 8;
  52 at CFG_DEPTH = 8 and SYNC_STAGES = 4. CFG_DEPTH is therefore limited to 8 (section 3).
  An isolated WRITE with no prog traffic: SYNC_STAGES + 33 = 35. cfg_rsp back-pressure does
  not appear in the sum: it only stops acceptance (credits), and a request once accepted
  never waits for response room, for the completion queue or for a HOLD or RUN.

Response credit sizing
  A credit returns one round trip after its acceptance: SYNC_STAGES + 5 xtal_clk edges to
  the response FIFO (crossing, pop, check, release, write, from the table above), then
  SYNC_STAGES + 3 sys_clk edges to the credit's next use (crossing, output register, taken
  with cfg_rsp ready, ready flop). A full-rate load, one prog WRITE per two xtal_clk, needs
  as many credits as beats fit in that loop:

  =================  ===============  ========================  ================
  sys_clk period     loop (ns)        beats in flight (6.67 ns  credits needed
                                      per beat at 300 MHz)
  =================  ===============  ========================  ================
  2 ns               7 x 3.33 + 5 x   5.0                       5
                     2 = 33.3
  5 ns               7 x 3.33 + 5 x   7.2                       8
                     5 = 48.3
  =================  ===============  ========================  ================

  ``RSP_DEPTH`` = 16 is twice the 5 ns figure; it also covers SYNC_STAGES = 4 (65 ns, 10
  credits) and prog READs (three edges more). The prog FIFO's own round trip (pop frees a
  slot SYNC_STAGES + 1 sys_clk edges later, then the ready flop) is SYNC_STAGES + 2 xtal_clk
  plus SYNC_STAGES + 2 sys_clk edges: 33.3 ns at 5 ns, 5 beats, within PROG_DEPTH = 8.

port_in (port-input apply)
  At each boundary, if a beat is waiting, one beat is popped and P0, P1 and P2 levels are
  all replaced. Every accepted beat is applied, in order.

port_evt (event arbiter)
  Sources: the core's events (MEM_CORRECTED and MEM_UNCORRECTABLE raised at S10; OUTL and
  ILLEGAL_OPCODE raised at S24) and the converter controller's CONV_OVERRUN (raised at a
  window boundary, S29). Within a machine cycle the order is therefore CONV_OVERRUN, MEM_*,
  OUTL or ILLEGAL_OPCODE. They never fall on the same xtal_clk; if both were valid
  together, CONV_OVERRUN would be written first and the core's event on the next clock. A beat that finds the FIFO full is dropped and sets the sticky
  overflow bit; the next beat written carries overflow = 1 and clears the bit.

10. Converter
=============

The converter is two units joined by two ``bedrock_handshake`` crossings:
``bedrock_conv_ctrl`` in xtal_clk (channel, window, tag, CRR, overrun) and
``bedrock_sar_seq`` in conv_clk (sample, eight SAR steps, result). The controller sends
start{channel, tag} once per window; the sequencer answers with result{code, tag}. CRR
changes only at a window boundary, so firmware sees the same CRR at the same instruction
whatever the phase or ratio of conv_clk, as long as conv_clk is fast enough (below).

Window
------

A window is 4 machine cycles (120 xtal_clk), from one boundary to the fourth boundary after
it. Windows follow each other without a gap from the first SEL AN until a core hold. SEL AN
executed in machine cycle k:

::

   machine cycle   |  k: SEL AN   |  k+1   |  k+2   |  k+3   |  k+4   |  k+5   |
   boundary_i                    S29      S29      S29      S29      S29
   sel_valid_i          _/\_ (S24)
   window          ....old......>|<----- new window, 120 xtal_clk ----->|<-- next window
   start_valid_o                  /\ S0: start{ch, tag+1}                /\ S0: start{ch, tag+2}
   result_valid_i                              /\  (tag+1: kept for the window's end)
   crr_o           previous CRR ........................................| code of tag+1
   ovr_valid_o                                  (no result by S29 of k+4: /\ in S0 of k+5)
   RAD in          k+1 .. k+4: previous CRR                             k+5 on: new channel

+--------------------------------+--------------------------------------------------------------+
| event                          | controller action                                            |
+================================+==============================================================+
| reset, core hold               | idle: no start, no overrun, CRR = 00H, channel = AN0; a      |
|                                | core hold acts from the boundary at which it starts (that    |
|                                | boundary ends no window)                                     |
+--------------------------------+--------------------------------------------------------------+
| SEL AN (``sel_valid_i``)       | channel register set at once; at the next boundary the       |
|                                | running window (if any) is abandoned, with no CRR update     |
|                                | and no overrun, and a new window starts                      |
+--------------------------------+--------------------------------------------------------------+
| window start (boundary)        | if the start handshake is ready: ``start_valid_o`` for one   |
|                                | clock in S0 with {channel, next tag}; else no start for      |
|                                | this window (see "Slow conv_clk")                            |
+--------------------------------+--------------------------------------------------------------+
| ``result_valid_i``, tag = the  | code kept for the window's end; any other tag, or a result   |
| window's start tag             | in a window that sent no start, is discarded                 |
+--------------------------------+--------------------------------------------------------------+
| window end (boundary), result  | CRR takes the code; seen from S0                             |
+--------------------------------+--------------------------------------------------------------+
| window end, no result          | CRR holds; CONV_OVERRUN {index = channel, data = 0} as a     |
|                                | one-clock ``ovr_valid_o`` in S0                              |
+--------------------------------+--------------------------------------------------------------+

A window that ends at the boundary of the SEL AN cycle itself is abandoned too. The tag
advances by one with every start sent (and is not cleared by a core hold), so a result from
before a SEL AN, a hold or a missed window can never match the current window. At most two
starts are outstanding against a result in flight, so the 3-bit tag never wraps onto a live
value. ``start_valid_o`` is raised only when ``start_ready_i`` was high in S29; the
handshake's ready falls only on a transfer, so every start transfers in the clock it is
raised and none is ever held across a boundary.

SAR sequencer
-------------

=================  ====================  ===========  =============  =======================
state              length (conv_clk)     adc_sample   adc_trial      on leaving
=================  ====================  ===========  =============  =======================
IDLE               until a start         0            last code      \-
SAMPLE             SAR_SAMPLE_CYCLES     1            80H            \-
STEP, bit b = 7    SAR_STEP_CYCLES       0            80H            bit 7 kept or cleared
STEP, bit b        SAR_STEP_CYCLES       0            r OR 2^b       bit b kept or cleared
STEP, bit b = 0    SAR_STEP_CYCLES (*)   0            r OR 01H       result{code, tag}
                                                                     offered
=================  ====================  ===========  =============  =======================

``r`` is the code decided so far. The start clock sets ``adc_channel_o``, raises
``adc_sample_o`` and puts the first trial 80H on the ladder, so the ladder has settled
before the MSB step. A bit is kept when the synchronized comparator says input >= ladder.
The comparator is read through a ``SYNC_STAGES`` bit synchronizer at the last clock of the
step, so the ladder and comparator get ``SAR_STEP_CYCLES - SYNC_STAGES`` conv_clk periods to
settle after each trial change. Channel, sample/hold and trial are flop outputs.

(*) The last step is stretched while the result register still holds an earlier result
that the result handshake has not taken; an offered result is never withdrawn or changed.
This cannot happen with the handshake latencies below (results are further apart than a
round trip); it is a safeguard, not a mode.

A start in any state restarts at once on the new channel: SAMPLE, trial 80H. A conversion
in progress is dropped. A result already offered stays offered until taken and is then
discarded by the controller (its tag is stale).

::

   conv_clk edge   E0        E0+SS        +ST        +2ST             +8ST     +8ST+1
   start_valid_i  _/\_
   state          IDLE | SAMPLE       | STEP b7  | STEP b6  | .... | STEP b0  | IDLE
   adc_sample_o   ____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\___________________________________________
   adc_trial_o    last | 80H ..................| r|40H    | .... | r|01H    | code
   result_valid_o ____________________________________________________/‾‾‾‾\______
                                                                  result moves ^

   SS = SAR_SAMPLE_CYCLES, ST = SAR_STEP_CYCLES. The result moves at E0 + SS + 8 ST + 1.

Parameters
----------

=================  =======  ========================  ========================================
parameter          default  legal range (elab check)  note
=================  =======  ========================  ========================================
SAR_SAMPLE_CYCLES  4        1..16                     sample/hold tracking time
SAR_STEP_CYCLES    4        SYNC_STAGES+1..16         settle time is STEP - SYNC_STAGES clocks
SYNC_STAGES        2        2..4                      comparator synchronizer and both
                                                      handshakes
=================  =======  ========================  ========================================

Handshake latencies
-------------------

Assumed of ``bedrock_handshake`` (two-phase toggle, registered ``dst_valid_o``), counting a
synchronizer flop that goes metastable and resolves one edge late:

+--------------------------------------------+--------------------------------------------+
| path                                       | latency                                    |
+============================================+============================================+
| source transfer edge to the edge at which  | <= SYNC_STAGES + 3 destination periods     |
| the destination's user takes dst_valid_o   |                                            |
+--------------------------------------------+--------------------------------------------+
| source transfer to src_ready_o high again  | <= (SYNC_STAGES + 2) x (source period +    |
|                                            | destination period)                        |
+--------------------------------------------+--------------------------------------------+

Slowest conv_clk
----------------

With X the xtal_clk period and P the conv_clk period, a window's result must reach the
controller by the boundary that ends the window:

==========================================  ====================================
step                                        worst case
==========================================  ====================================
start raised (S0), moves at the end of S0   1 X
start crossing into conv_clk                (SYNC_STAGES + 3) P
sample, 8 steps, result moves               (SS + 8 ST + 1) P
result crossing into xtal_clk               (SYNC_STAGES + 3) X
budget                                      120 X
==========================================  ====================================

::

   f_conv / f_xtal  >=  (SS + 8 ST + SYNC_STAGES + 4) / (116 - SYNC_STAGES)

=========================  =============  =================================================
SS, ST, SYNC_STAGES        conv_clk       notes
=========================  =============  =================================================
4, 4, 2 (default)          >= 0.368 xtal  42 / 114; period <= 2.71 X; 110.5 MHz at 300 MHz
1, 3, 2 (fastest)          >= 0.272 xtal  31 / 114
4, 5, 3                    >= 0.451 xtal  51 / 113
16, 16, 4 (slowest)        >= 1.357 xtal  conv_clk must be faster than xtal_clk
=========================  =============  =================================================

At the defaults and conv_clk = xtal_clk a window's conversion takes at most 48 of its 120
xtal_clk. Parameter sets with SS + 8 ST + 2 SYNC_STAGES + 4 > 116 cannot meet the window with
both clocks at 300 MHz.

Slow conv_clk: overrun and recovery
-----------------------------------

Slower than the bound, the result arrives after its window has ended, carries a stale tag
and is discarded; every window raises one CONV_OVERRUN and CRR holds its last value. Much
slower still (start round trip over one window: P above about 28 X at SYNC_STAGES = 2), the
start handshake is still busy at some boundaries; such a window sends no start and ends in
an overrun like the others. Neither unit ever waits on the other across a window: the
controller only starts into a ready handshake, and a new start always restarts the
sequencer. So there is exactly one CONV_OVERRUN per missed window and nothing to clear on
recovery: once conv_clk is back within the bound, the first window whose start goes out
afterwards updates CRR at its end (at most two more overruns: the window running during the
change, and the next one if the start handshake is still busy at the boundary that starts
it).

11. Program memory ECC
======================

Each program word is stored as 8 data bits d7..d0 and 5 check bits c4..c0 of an extended
Hamming code (single-error correcting, double-error detecting), in bits 12:0 of the
``fakeram7_2048x39`` word (bits 38:13 written 0, never read):

=======  =========================================================  ======================
bits     content                                                    code
=======  =========================================================  ======================
7:0      d7..d0                                                     data
8        c0 = d0 ^ d1 ^ d3 ^ d4 ^ d6                                Hamming position 1
9        c1 = d0 ^ d2 ^ d3 ^ d5 ^ d6                                Hamming position 2
10       c2 = d1 ^ d2 ^ d3 ^ d7                                     Hamming position 4
11       c3 = d4 ^ d5 ^ d6 ^ d7                                     Hamming position 8
12       c4 = XOR of d7..d0 and c3..c0 (the 13-bit word has even    overall parity
         parity)
=======  =========================================================  ======================

The Hamming positions 1..12 hold c0, c1, d0, c2, d1, d2, d3, c3, d4, d5, d6, d7. On a read
the syndrome s3..s0 is each check bit recomputed from the data, XOR the stored one, and p is
the parity of all 13 bits:

===========================  ==============================================================
syndrome, parity             result
===========================  ==============================================================
s = 0, p even                clean
p odd, s = 0                 single error in c4: corrected
p odd, s = 1..12             single error at Hamming position s: that bit corrected
p odd, s = 13..15            uncorrectable (three or more bits)
p even, s /= 0               uncorrectable (double error)
===========================  ==============================================================

``bedrock_ecc_enc`` and ``bedrock_ecc_dec`` (``rtl/mem``) are the encoder and the decoder;
the loader encodes on a prog WRITE and decodes on a prog READ, the core decodes every fetch.

Fetch check and scrub
  Every fetch (opcode in C1; second byte or JMPP/MOVP table byte in C2) is decoded in S3 of
  its machine cycle, a step of its own, so no instruction changes its cycle count. At S10 of
  the same machine cycle:

  * a single-bit error: the instruction uses the corrected byte; the corrected word is
    written back to program memory at the fetch address (the memory port is free in S10);
    MEM_CORRECTED {address} is raised. A second fetch of that word raises nothing.
  * an uncorrectable word: MEM_UNCORRECTABLE {address} is raised and the instruction does
    not commit: nothing of it takes effect after that fetch (no register, flag, RAM, PC,
    timer or interrupt command, port, expander, converter or event of it). The core is held
    from the next boundary, as by HOLD; the loader raises the hold request and sets the
    sticky memory-error flag, which every response shows until the next RUN. RUN restarts
    the firmware at 000H.

prog READ
  While held, a prog READ returns the decoded byte and its status (clean, corrected or
  uncorrectable; an uncorrectable word's data bits are returned as stored) in the response;
  it writes nothing back and raises no port_evt event (a prog WRITE of the word repairs it).

Error injection is a testbench matter: tests flip bits in the memory model's array. The
product has no injection input.

12. Bad input
=============

+------------------------------------------------+-----------------------------------------------+
| condition                                      | behaviour                                     |
+================================================+===============================================+
| removed or undefined opcode                    | one-cycle NOP, PC + 1, ILLEGAL_OPCODE event   |
+------------------------------------------------+-----------------------------------------------+
| RAD before the first conversion after SEL AN   | previous CRR                                  |
+------------------------------------------------+-----------------------------------------------+
| SEL AN during a conversion                     | conversion abandoned (no CONV_OVERRUN for     |
|                                                | it), restarted on the new channel at the      |
|                                                | next boundary                                 |
+------------------------------------------------+-----------------------------------------------+
| conv_clk too slow for the window               | CRR holds, one CONV_OVERRUN per missed window |
+------------------------------------------------+-----------------------------------------------+
| port_evt full                                  | beat dropped, overflow on the next beat       |
+------------------------------------------------+-----------------------------------------------+
| cfg: reserved bits, unknown command, filter    | refused with RESERVED, COMMAND or RANGE;      |
| above T1_FILT_MAX                              | configuration unchanged                       |
+------------------------------------------------+-----------------------------------------------+
| prog while the core runs                       | refused with NOT_HELD, memory unchanged       |
+------------------------------------------------+-----------------------------------------------+
| prog READ while the core runs                  | refused with NOT_HELD                         |
+------------------------------------------------+-----------------------------------------------+
| single-bit error in a fetched program word     | corrected, written back at S10,               |
|                                                | MEM_CORRECTED {address}                       |
+------------------------------------------------+-----------------------------------------------+
| uncorrectable fetched program word             | no commit, core held from the next            |
|                                                | boundary, MEM_UNCORRECTABLE {address},        |
|                                                | sticky mem_error in responses until RUN       |
+------------------------------------------------+-----------------------------------------------+
| RESET mid-instruction, mid-load, mid-config,   | no partial state: configuration default, no   |
| mid-scrub, mid-readback                        | torn memory word, no half-delivered beat; a   |
|                                                | program memory or data RAM write in flight    |
|                                                | stored whole or not at all (section 13,       |
|                                                | "Memories")                                   |
+------------------------------------------------+-----------------------------------------------+

13. Unit interfaces
===================

Every module: one per file, ``clk_i`` and an active-low asynchronous ``rst_ni`` unless
noted, outputs from flops where the table says "registered". Types from ``bedrock_pkg``.

CDC library (``rtl/cdc``)
-------------------------

``bedrock_sync_bit #(SYNC_STAGES = 2, RESET_VALUE = 1'b0)``: ``clk_i, rst_ni, d_i, q_o``.
q_o follows d_i after SYNC_STAGES clk_i edges; resets to RESET_VALUE.

``bedrock_reset_sync #(SYNC_STAGES = 2)``: ``clk_i, arst_i`` (active high, asynchronous),
``rst_no``. Asserts at once, releases after SYNC_STAGES clk_i edges.

``bedrock_reset_seq #(SYNC_STAGES = 2)``: ``reset_i, xtal_clk_i, conv_clk_i, sys_clk_i,
xtal_rst_no, conv_rst_no, sys_rst_no``. xtal_rst_no releases only after conv_rst_no and
sys_rst_no have released and their flags crossed into xtal_clk.

``bedrock_async_fifo #(WIDTH, DEPTH, SYNC_STAGES = 2)``: write side ``wr_clk_i, wr_rst_ni,
wr_valid_i, wr_ready_o, wr_ready_next_o, wr_data_i[WIDTH-1:0]``; read side ``rd_clk_i,
rd_rst_ni, rd_valid_o, rd_ready_i, rd_data_o``. DEPTH a power of two >= 2. wr_ready_o, rd_valid_o
and rd_data_o registered; wr_ready_next_o is the value wr_ready_o takes at the next wr_clk edge
(for a user that registers its own ready in front of the FIFO). A beat moves on a side when valid and ready are both high. The FIFO holds DEPTH
beats, its read-side output register included. A write is visible on rd_valid_o after
SYNC_STAGES + 1 rd_clk edges; a read frees its slot for the writer after SYNC_STAGES + 1
wr_clk edges. Below a depth of one round trip (about 2 x SYNC_STAGES + 3 clocks) the
sustained rate is DEPTH beats per round trip.

``bedrock_handshake #(WIDTH, SYNC_STAGES = 2)``: source ``src_clk_i, src_rst_ni, src_valid_i,
src_ready_o, src_data_i``; destination ``dst_clk_i, dst_rst_ni, dst_valid_o, dst_data_o``.
A source transfer (valid and ready) is delivered as a one-clk_i pulse of dst_valid_o with
dst_data_o (registered, held until the next transfer); src_ready_o is low from the transfer
until the acknowledge is back. Every value exactly once, untorn. Two-phase (toggle)
protocol: the source toggles a request flop and holds its data register; the destination
takes the data on the synchronized toggle and returns it as the acknowledge. dst_valid_o
comes SYNC_STAGES + 1 dst_clk edges after the transfer. Both sides are reset together by
RESET; resetting one side alone may lose or repeat one value.

Memories (``rtl/mem``)
----------------------

``bedrock_progmem``: ``clk_i, rst_ni, en_i, we_i, addr_i[10:0], wdata_i[12:0],
rdata_o[12:0]`` (``PM_WORD_W`` = 13: the stored word, data and check bits). One port, one
``fakeram7_2048x39`` (bits 38:13 tied 0, unused) behind a port register; simulation uses the
project's own model of that macro, chosen by the file list. The contents have no reset.

=====  ============================================================================
edge   port
=====  ============================================================================
n      port register: ``en = en_i and rst_ni``, ``we = we_i and rst_ni``, ``addr =
       addr_i``, ``wdata = wdata_i``
n+1    the macro reads the word at ``addr`` when ``en`` (it is on rdata_o until edge
       n+2; rdata_o is undefined in other clocks), and stores ``wdata`` there when
       ``en`` and ``we``
=====  ============================================================================

The port register holds the macro's only inputs: none of them ever changes except at an
xtal_clk edge, RESET or not. Its address and data registers have no reset; its two enables
clear synchronously, by rst_ni sampled at their edge. A macro whose CE or WE moved inside
its setup or hold window (an asynchronous clear would move them at RESET's own time) may
write some cells of the addressed word and not others. The port register's enables come
from the owners' enable flops, which RESET clears asynchronously; its address and data come
from the owners' datapath registers through the owner select, which have no reset and change
only at xtal_clk edges. So, for a request the owners register at edge n-1:

* registered while RESET's clear was still settling (an owner's enable flop whose clear
  meets that edge may pulse or settle late; the select, which samples held_o as RESET sets
  it, may settle late too), its address or word may be unsettled, but it reaches the port
  register at n, when rst_ni has been low for a whole period (section 2 gives how long it
  stays low): dropped;
* registered cleanly, it reaches the port register with its own address and word, and the
  select that chose them settled at n-1. With rst_ni high at n it is performed whole at
  n+1, whatever RESET does after n. With RESET asserted well before n, its enables are low
  at n: dropped. With RESET asserting close to n, the enable flops' inputs only fall (the
  owners' flops clear, rst_ni falls): each enable flop samples a falling input like a
  synchronizer's first stage and has the rest of the period to settle before the macro uses
  it, a whole period less the skew of the reset tree between the owners' flops and the port
  register (an MTBF argument, as for the data RAM's write stage below; both enable flops
  carry the synthesis attribute of synchronizer flops). Each settles to 0 or to its request,
  never to a request that was not made, so the macro does the access whole, or nothing (CE
  low, assuming, as for any SRAM, that WE has no effect without CE), or a read (WE low).

A select that flips at n, as RESET sets held_o, chooses the address of the access at n+1,
which is dropped. A write that becomes a read, and any read performed after RESET, is
harmless: the core is held and the loader's READ stages are cleared, so no one takes the
word. A write in flight at RESET is therefore stored whole or not at all, and no other word
changes. The port register has no clear: if xtal_clk stops while it holds an access, the
macro performs that access, whole, at the first edge after the clock returns, RESET or not;
at power-up it holds no defined value until its first edge under RESET, so the macro's first
edge may access an arbitrary word, whose contents are undefined at power-up anyway.

The loader and the core share the port (``bedrock_mcu``): en_i and we_i are the OR of the
two owners' enables (the loader's only while held, the core's only while running, never
both), and addr_i and wdata_i come through a mux selected by held_o registered one xtal_clk
late; the loader drives the port only from an edge that saw held_o high, the core only from
S1, one clock after the select returns to it at S29. The port register delays both owners
alike, so the macro sees the same order one clock later: the core's reads at S2, its
write-back at S10, the loader's accesses at P + 3 (section 9). The owners' address and data
registers and the select are datapath flops without reset: were they reset, a RESET near
the port register's edge could hand it a mixed word or address, for example the all-zero
word, a valid code word, at 000H, where SECDED cannot see it.

``bedrock_ecc_enc``: combinational, ``data_i[7:0], word_o[12:0]``. ``bedrock_ecc_dec``:
combinational, ``word_i[12:0], data_o[7:0]`` (corrected), ``word_o[12:0]`` (corrected word,
for write-back), ``status_o`` (``ecc_status_e``). Section 11 gives the code.

``bedrock_dataram``: ``clk_i, we_i, waddr_i[5:0], wdata_i[7:0], raddr_i[5:0], rdata_o[7:0]``.
64 x 8 flops, not reset. Write on clk_i when we_i; rdata_o = the word at raddr_i registered
(one clock of latency; a read of the address written in the same clock returns the old
word).

``bedrock_ram_write_stage`` (parameters ADDR_W, DATA_W): ``clk_i, rst_ni, we_i, waddr_i,
wdata_i, we_o, waddr_o, wdata_o``. The core's data RAM write reaches ``bedrock_dataram``
through it. The core decodes its write (enable, address, data) from registers that RESET
clears asynchronously; fed straight to a flop array that RESET keeps, a RESET just before
the write edge would move the enable, address and data inside the flops' setup window, each
bit at its own time, and could store a byte that was never written or change bits of
another byte. The stage therefore registers the request twice, and the array takes it from
the second stage:

=====  ============================================================================
edge   stage
=====  ============================================================================
n      request: ``req_we = we_i and rst_ni``, ``req_addr = waddr_i``, ``req_data =
       wdata_i``
n+1    commit: ``we_o = req_we and rst_ni``; ``waddr_o``, ``wdata_o`` = the request's
n+2    ``bedrock_dataram`` stores ``wdata_o`` at ``waddr_o`` when ``we_o``
=====  ============================================================================

Address and data registers have no reset; both enables clear synchronously, by rst_ni
sampled at their edge. None of the array's inputs ever changes except at an xtal_clk edge.
A request captured at edge n while RESET's clear was still settling is dropped at n+1,
because rst_ni has been low for a whole period by then (section 2 gives how long it stays
low); its address and data may be unsettled, but the array's enable is then 0. A request
captured cleanly is stored whole at n+2 if rst_ni is still high at n+1, and dropped
otherwise. RESET may assert close to edge n+1, where the commit enable samples rst_ni like a
synchronizer's first stage: it has a whole period to settle before the array uses it, so
the chance that it has not is that of a one-flop synchronizer with that much resolution
time (an MTBF argument, not a certainty; both enable flops carry the synthesis attribute of
synchronizer flops). So a write in flight at RESET is stored whole or not at all, and no
other byte changes. In the core the array takes a byte
decoded at S23 at the edge that ends S25, and one decoded at S24 at the edge that ends S26;
the next operand read is at S5 of a later machine cycle, so firmware sees no difference.

Core (``rtl/core``)
-------------------

``bedrock_timing_gen``: ``clk_i, rst_ni, run_i, state_o[4:0], boundary_o, ale_o``. state_o
counts 0..29 from reset; boundary_o = (state_o == 29); ale_o registered, high in S0..S5 of
cycles that begin with run_i high.

``bedrock_decoder``: combinational, ``opcode_i[7:0], dec_o (decode_t)``.

``bedrock_alu``: combinational, ``op_i (alu_op_e), a_i[7:0], b_i[7:0], c_i, ac_i, result_o[7:0],
c_o, ac_o``. a_i is the accumulator, b_i the operand. ALU_PASS: result = b. ADD: a+b. ADDC:
a+b+c. ANL/ORL/XRL: a op b. INC/DEC/CLR/CPL/SWAP/RL/RR: on a. RLC/RRC: through c. DA: as in
section 7. CLRC/CPLC: result = a, c_o = 0 / ~c. c_o and ac_o equal c_i and ac_i where the
operation does not change them.

``bedrock_timer``: ``clk_i, rst_ni, clear_i, tick_i, t1_fall_i, strt_t_i, strt_cnt_i, stop_i,
load_i, load_value_i[7:0], tf_clear_i, count_o[7:0], tf_o, overflow_o``. clear_i is the
synchronous core hold: on the next edge every register takes its reset value (one reset value
per register group, shared by rst_ni and clear_i; the same holds for ``bedrock_irq_ctrl``,
``bedrock_port_unit`` and the core's own registers). tick_i is high in S20. t1_fall_i is a one-clock pulse per falling
edge of the filtered T1. overflow_o pulses in the clock after an FF to 00 count.

``bedrock_irq_ctrl``: ``clk_i, rst_ni, clear_i, decide_i, t0_low_i, timer_ovf_i, en_i_i,
dis_i_i, en_tcnti_i, dis_tcnti_i, reti_i, take_o, vector_o[10:0], in_service_o,
timer_pending_o``. decide_i is high in S27 of an instruction's last cycle; t0_low_i is the S20
sample (1 = T0 low); en/dis/reti are one-clock pulses from the executing instruction, at the
latest in S24 of its last cycle. take_o is registered: high from the clock after decide_i
until the next decide_i when an entry was decided.

``bedrock_t1_filter #(T1_FILT_MAX = 15)``: ``clk_i, rst_ni, t1_sync_i, length_i[7:0],
t1_o, fall_o``. t1_sync_i after the bit synchronizer. t1_o registered, resets to 1; fall_o
pulses for one clock when t1_o falls.

``bedrock_core``: the CPU with its decoder, ALU, data RAM, timer, interrupt controller, T1
filter, port unit and expander. Ports: ``clk_i, rst_ni, state_i[4:0], boundary_i, hold_req_i,
held_o, pm_en_o, pm_we_o, pm_addr_o[10:0], pm_wdata_o[12:0], pm_rdata_i[12:0],
mem_error_o, t1_filt_i[7:0], p0_in_i, p1_in_i, p2_in_i [7:0], t0_i, t1_i`` (raw pins),
``exp_data_i[3:0], p0_o, p0_oe_o, p1_o, p1_oe_o, p2_o, p2_oe_o, prog_o, sel_valid_o,
sel_channel_o, crr_i[7:0], evt_valid_o, evt_o (evt_t)``. held_o is 1 from reset until RUN.
pm_we_o with pm_wdata_o is the scrub write-back request in S9, stored at S10 (only while
running); mem_error_o is a
one-clock pulse with the MEM_UNCORRECTABLE event, for the loader's hold request and sticky
flag. The memory port and the check, in a machine cycle that reads a word (C1; C2 of a
two-byte instruction, JMPP or MOVP), by the edge that registers each step:

=====  ====================================================================================
edge   core
=====  ====================================================================================
S0     pm_en_o and pm_addr_o (the fetch address) registered; the memory's port register
       takes them at S1
S2     the memory reads; its output holds the 13-bit word on pm_rdata_i through S3
S3     ``bedrock_ecc_dec`` on pm_rdata_i, registered: byte (opcode or operand), status and
       corrected word; PC + 1
S4     C1: ``bedrock_decoder`` on the corrected opcode, registered (operand reads, ALU and
       tests follow from S5)
S8     corrected: pm_en_o, pm_we_o high for one clock (S9) with pm_wdata_o = the corrected
       word and pm_addr_o still the fetch address; the port register takes it at S9 and
       the memory stores it at S10
S10    corrected: MEM_CORRECTED {address, 0} on evt_valid_o/evt_o (high in S11);
       uncorrectable: MEM_UNCORRECTABLE {address, 0} with mem_error_o (both high in S11)
S27    uncorrectable: the hold is taken (held_o from S28, held from the next S0, even after
       C1 of a two-cycle instruction); no interrupt decision is made
=====  ====================================================================================

From S4 of a cycle whose read was uncorrectable, every step that would change a register,
flag, RAM word, PC, SP, T, TF, an enable, a port latch or pad, PROG or P23:P20, or raise
SEL AN or an OUTL or ILLEGAL_OPCODE event, is blocked. The instruction event of S24 and the
fetch event of S10 are on different clocks of the one event port.

``bedrock_port_unit``: ``clk_i, rst_ni, clear_i, latch_we_i, latch_sel_i[1:0],
latch_value_i[7:0], in_sel_i[1:0], p0_in_i, p1_in_i, p2_in_i [7:0], in_value_o[7:0],
exp_cmd_i, exp_code_i[1:0], exp_port_i[1:0], exp_prog_fall_i, exp_drive_i, exp_write_i,
exp_nibble_i[3:0], exp_sample_i, exp_data_i[3:0], exp_read_o[3:0], exp_prog_rise_i,
exp_end_i, p0_o, p0_oe_o, p1_o, p1_oe_o, p2_o, p2_oe_o, prog_o``. Each strobe is one clock
from the core's sequencer: latch_we_i at S24 (OUTL), exp_cmd_i at S14 of C1, exp_prog_fall_i
at S19 of C1, exp_drive_i at S29 of C1 (write nibble, or released when exp_write_i is 0),
exp_sample_i at S18 of C2, exp_prog_rise_i at S20 of C2, exp_end_i at S29 of C2. Pads and
PROG are flops. The strong pull-up pulse (section 7) is one shared counter with a bit mask
per port; pulses never overlap (their starts are at least a machine cycle apart). A pulse
still running when the core hold starts ends with it: the hold is a synchronous reset, so
from the first held S0 every pad is released.

For the testbench's retirement monitor the core keeps three
internal signals with these names: ``instr_start`` (one xtal_clk pulse in S0 of C1 of every
instruction and of every interrupt entry), ``instr_pc`` (its address; the next
instruction's address for an entry) and ``instr_is_entry``, the last two valid in the clock
of ``instr_start``.

Streams (``rtl/stream``)
------------------------

``bedrock_rsp_credit #(RSP_DEPTH = 16)``: sys_clk. ``clk_i, rst_ni, cfg_valid_i,
cfg_room_i, cfg_ready_o, cfg_push_o, prog_valid_i, prog_room_i, prog_ready_o, prog_push_o,
rsp_take_i``. cfg_room_i and prog_room_i are the FIFOs' ``wr_ready_next_o`` (room after this
edge: ``wr_ready_o`` as it will be, an output of ``bedrock_async_fifo`` for exactly this
use); cfg_push_o = cfg_valid_i and cfg_ready_o, the FIFO's write (same for prog);
rsp_take_i = cfg_rsp valid and ready. cfg_ready_o and prog_ready_o registered; section 9
gives the rule.

``bedrock_loader #(T1_FILT_MAX = 15, RSP_DEPTH = 16)``: ``clk_i, rst_ni, boundary_i``; cfg
FIFO read side ``cfg_valid_i, cfg_ready_o, cfg_i (cfg_beat_t)``; prog FIFO read side
``prog_valid_i, prog_ready_o, prog_i (prog_beat_t)``; response FIFO write side
``rsp_valid_o, rsp_ready_i, rsp_o (rsp_beat_t)``; program memory port ``pm_en_o, pm_we_o,
pm_addr_o[10:0], pm_wdata_o[12:0], pm_rdata_i[12:0]`` (used only while held);
``hold_req_o`` (1 from reset), ``held_i``, ``mem_error_i``; ``cfg_o (config_t)``,
registered, changed only on boundary_i. cfg_ready_o and prog_ready_o are the pops
(combinational: round robin, prog not while a HOLD or RUN is unanswered); the popped
request goes into the take register. rsp_valid_o and rsp_o registered, rsp_valid_o one
clock per response; rsp_ready_i is only checked (it is 1 whenever rsp_valid_o is). The
loader is the take register and these four units; ``bedrock_loader_pkg`` holds their
``cq_wait_e`` (none, boundary, event) and ``hold_op_e`` (HOLD, RUN):

``bedrock_loader_check #(T1_FILT_MAX = 15)``: request check and stage. ``clk_i, rst_ni,
boundary_i, req_valid_i, req_prog_i, cfg_req_i (cfg_beat_t), prog_req_i (prog_beat_t),
prog_ok_i, entry_o (rsp_beat_t), wait_o (cq_wait_e), hold_push_o, hold_op_o (hold_op_e),
cfg_o (config_t)``. From the take register: checks a cfg request, assembles the response
entry of every request (prog_ok_i, the memory unit's held decision, gives a prog request's
status) and its wait; combinational. Registered: the stage register and cfg_o (the stage
register at every boundary edge).

``bedrock_loader_hold #(RSP_DEPTH = 16)``: hold sequencer. ``clk_i, rst_ni, push_valid_i,
push_op_i (hold_op_e), push_slot_i, block_i, held_i, mem_error_i, hold_req_o,
mem_error_o, busy_o, done_valid_o, done_slot_o``. The hold queue and its head's state
(acted or not), the hold request, the sticky memory-error flag and the wait for the hold
after a memory error, all registered. block_i: a prog request is in the take register or
the memory unit. busy_o: the queue is not empty. done_valid_o (combinational from flops and
held_i) marks the head's slot complete.

``bedrock_loader_mem #(RSP_DEPTH = 16)``: memory access. ``clk_i, rst_ni, req_valid_i,
req_i (prog_beat_t), req_slot_i, held_i, hold_req_i, req_ok_o, busy_o, pm_en_o, pm_we_o,
pm_addr_o, pm_wdata_o, pm_rdata_i, done_valid_o, done_slot_o, done_data_o[7:0],
done_ecc_o (ecc_status_e)``. req_ok_o = held_i and hold_req_i (the held decision at the
check edge). A request is accepted every clock: the port registers (``bedrock_ecc_enc`` in
front of pm_wdata_o) at P + 1; a READ then follows its slot through the clock of the
memory's port register and the clock in which the memory's output holds the word; done_*
are ``bedrock_ecc_dec`` of pm_rdata_i in that clock (the decode step ends in the completion
queue at P + 4). busy_o: a port access or a READ in flight (a WRITE's clock in the memory's
port register is not counted: a RUN waiting for it acts at the earliest on the edge that
stores the word, and the core's first request reaches the port register four edges after
that: held_o falls at an S28 edge, the select returns at S29, the request leaves at S0, the
port register takes it at S1).

``bedrock_loader_cq #(RSP_DEPTH = 16)``: completion queue. ``clk_i, rst_ni, boundary_i,
push_valid_i, push_rsp_i (rsp_beat_t), push_wait_i (cq_wait_e), push_slot_o,
hold_done_valid_i, hold_done_slot_i, read_done_valid_i, read_done_slot_i,
read_done_data_i[7:0], read_done_ecc_i (ecc_status_e), held_i, mem_error_i, rsp_valid_o,
rsp_o (rsp_beat_t)``. RSP_DEPTH entries written at the tail (push_slot_o), one per clock;
a boundary edge ends every boundary wait written before it; the hold sequencer and the
memory unit end event waits by slot (a READ's done also writes rdata and ecc). The head is
released into the registered rsp_valid_o/rsp_o one clock after its wait is over, with
held_i and mem_error_i (the sticky flag) of that clock.

``bedrock_port_in_apply``: ``clk_i, rst_ni, boundary_i, in_valid_i, in_ready_o, in_i
(port_in_beat_t), p0_o, p1_o, p2_o [7:0]`` (reset FFH, changed only on boundary_i).
in_ready_o = boundary_i: the FIFO's output register holds the beat until the boundary.

``bedrock_evt_arbiter``: ``clk_i, rst_ni, core_valid_i, core_evt_i (evt_t), conv_valid_i,
conv_evt_i (evt_t), fifo_valid_o, fifo_ready_i, fifo_data_o (evt_beat_t)``. The beat is
registered one xtal_clk after its source's valid and presented for one clock; if
fifo_ready_i is low then, it is dropped.

Converter (``rtl/conv``)
------------------------

``bedrock_conv_ctrl``: xtal_clk. ``clk_i, rst_ni, clear_i`` (core hold), ``boundary_i,
sel_valid_i, sel_channel_i, crr_o[7:0], start_valid_o, start_ready_i, start_o (conv_start_t),
result_valid_i, result_i (conv_result_t), ovr_valid_o, ovr_evt_o (evt_t)``.

``bedrock_sar_seq #(SAR_SAMPLE_CYCLES = 4, SAR_STEP_CYCLES = 4, SYNC_STAGES = 2)``: conv_clk.
``clk_i, rst_ni, start_valid_i, start_i (conv_start_t), result_valid_o, result_ready_i, result_o
(conv_result_t), adc_channel_o, adc_sample_o, adc_trial_o[7:0], adc_comp_i`` (asynchronous).
