# Timing constraints for bedrock_exp8243 on ASAP7 (times in ps): one clock with its sign-off
# margins, maximum and minimum port delays on every port, and false paths only from the
# asynchronous pins into their synchronizers.

set clk_period 3333

create_clock -name clk -period $clk_period [get_ports clk_i]

# Sign-off margin on the clock: setup keeps 100 ps (3 % of the 3.333 ns period) for the clock
# source's jitter and for the skew to the MCU's and the pads' own clock trees, which the block
# cannot see; hold keeps 20 ps (one to two ASAP7 gate delays) for on-chip variation at the fast
# corner, which the NLDM models and the extraction do not carry
set setup_margin 100
set hold_margin  20
set_clock_uncertainty -setup $setup_margin [all_clocks]
set_clock_uncertainty -hold  $hold_margin  [all_clocks]

# Maximum port delays: the pads and the wiring to the MCU and the port pins use a fifth of the
# period outside the block
set clk_io [expr {0.2 * $clk_period}]
# Minimum port delays, the fastest the outside can be, so that hold is checked at every port.
# A block-level convention: the outside flops' clock reaches them no earlier than this block's
# clock port, and any skew beyond that is the hold margin's. An input can then change at the
# clock's edge (a driving flop with no clock-to-output delay); an output must stay for the
# receiving flop's hold time after the edge, which as a minimum output delay is its negative:
# an ASAP7 flop's (DFFHQNx1, fast corner) is up to 31.7 ps with slow data, taken as 35 ps
set in_min   0
set rx_hold  35
set out_min  [expr {-$rx_hold}]

# ------------------------------------------------------------------------------------------------
# Outputs: all from flops, consumed outside the block
# ------------------------------------------------------------------------------------------------
set outputs [get_ports {bus_o* bus_oe_o p4_o* p4_oe_o* p5_o* p5_oe_o* \
  p6_o* p6_oe_o* p7_o* p7_oe_o* short_prog_o}]
set_output_delay -max $clk_io  -clock clk $outputs
set_output_delay -min $out_min -clock clk $outputs

# ------------------------------------------------------------------------------------------------
# Asynchronous inputs: delayed against clk_i like every port, then cut, because each one goes
# straight into a bit synchronizer (the reset into the reset synchronizer)
# ------------------------------------------------------------------------------------------------
set async_inputs [get_ports {reset_i prog_i cs_ni bus_i* p4_i* p5_i* p6_i* p7_i* \
  short_prog_clear_i}]
set_input_delay -max $clk_io -clock clk $async_inputs
set_input_delay -min $in_min -clock clk $async_inputs
set_false_path -from [get_ports reset_i]            ;# asserts asynchronously, released through the reset synchronizer
set_false_path -from [get_ports prog_i]             ;# the MCU's PROG, asynchronous to clk_i, enters a bit synchronizer
set_false_path -from [get_ports cs_ni]              ;# chip select, asynchronous to clk_i, enters a bit synchronizer
set_false_path -from [get_ports bus_i*]             ;# the MCU's P23:P20, asynchronous, one bit synchronizer per line; used only at PROG's synchronized edges
set_false_path -from [get_ports {p4_i* p5_i* p6_i* p7_i*}] ;# port pin levels, asynchronous, one bit synchronizer per pin
set_false_path -from [get_ports short_prog_clear_i] ;# status clear, asynchronous, enters a bit synchronizer
