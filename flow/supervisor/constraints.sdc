# Timing constraints for bedrock_supervisor on ASAP7 (times in ps): one clock with its sign-off
# margins, maximum and minimum port delays on every port against it, and the asynchronous pins
# cut into their synchronizers.

set clk_period 3333

create_clock -name clk -period $clk_period [get_ports clk_i]

# Sign-off margin on the clock: setup keeps 100 ps (3 % of the 3.333 ns period) for the clock
# source's jitter and for the skew to the fabric's and the pads' own clock trees, which the block
# cannot see; hold keeps 20 ps (one to two ASAP7 gate delays) for on-chip variation at the fast
# corner, which the NLDM models and the extraction do not carry
set setup_margin 100
set hold_margin  20
set_clock_uncertainty -setup $setup_margin [all_clocks]
set_clock_uncertainty -hold  $hold_margin  [all_clocks]

# Maximum port delays: the APB fabric and the pads use a fifth of the period outside the block
set io_delay [expr {0.2 * $clk_period}]
# Minimum port delays, the fastest the outside can be, so that hold is checked at every port.
# A block-level convention: the outside flops' clock reaches them no earlier than this block's
# clock port, and any skew beyond that is the hold margin's. An input can then change at the
# clock's edge (a fabric flop with no clock-to-output delay); an output must stay for the
# receiving flop's hold time after the edge, which as a minimum output delay is its negative:
# an ASAP7 flop's (DFFHQNx1, fast corner) is up to 31.7 ps with slow data, taken as 35 ps
set in_min   0
set rx_hold  35
set out_min  [expr {-$rx_hold}]

# ------------------------------------------------------------------------------------------------
# Synchronous ports: the APB4 completer, the reset request and the interrupt
# ------------------------------------------------------------------------------------------------
set sync_inputs [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set sync_outputs [get_ports {prdata_o* pready_o pslverr_o reset_req_o irq_o}]
set_input_delay  -max $io_delay -clock clk $sync_inputs
set_input_delay  -min $in_min   -clock clk $sync_inputs
set_output_delay -max $io_delay -clock clk $sync_outputs
set_output_delay -min $out_min  -clock clk $sync_outputs

# ------------------------------------------------------------------------------------------------
# Asynchronous inputs: delayed against the clock they are synchronized into, then cut
# ------------------------------------------------------------------------------------------------
set_input_delay -max $io_delay -clock clk [get_ports {reset_i ale_i kick_i}]
set_input_delay -min $in_min   -clock clk [get_ports {reset_i ale_i kick_i}]
set_false_path -from [get_ports reset_i] ;# asserts asynchronously and is released through the reset synchronizer
set_false_path -from [get_ports ale_i]   ;# the MCU's ALE, from xtal_clk with no relation to clk_i, enters a bit synchronizer
set_false_path -from [get_ports kick_i]  ;# firmware-driven pin from xtal_clk, enters a bit synchronizer
