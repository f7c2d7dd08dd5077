# Timing constraints for bedrock_mcu on ASAP7 (times in ps): three asynchronous clocks with their
# sign-off margins, maximum and minimum port delays against each port's own domain, and bounded
# delays on every clock-domain crossing.

set sys_period  2000
set xtal_period 3333
set conv_period 3333

create_clock -name sys_clk  -period $sys_period  [get_ports sys_clk_i]
create_clock -name xtal_clk -period $xtal_period [get_ports xtal_clk_i]
create_clock -name conv_clk -period $conv_period [get_ports conv_clk_i]

# Sign-off margin on every clock: setup keeps 100 ps (5 % of the 2 ns sys_clk period) for the
# clock source's jitter and for the skew to the fabric's and the pads' own clock trees, which
# the block cannot see; hold keeps 20 ps (one to two ASAP7 gate delays) for on-chip variation
# at the fast corner, which the NLDM models and the extraction do not carry
set setup_margin 100
set hold_margin  20
set_clock_uncertainty -setup $setup_margin [all_clocks]
set_clock_uncertainty -hold  $hold_margin  [all_clocks]

# Maximum port delays: the fabric and the pads use a fifth of each period outside the block
set sys_io  [expr {0.2 * $sys_period}]
set xtal_io [expr {0.2 * $xtal_period}]
set conv_io [expr {0.2 * $conv_period}]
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
# sys_clk ports: the five valid/ready streams
# ------------------------------------------------------------------------------------------------
set sys_inputs [get_ports {port_evt_ready_i port_in_valid_i port_in_data_i* cfg_valid_i cfg_data_i* \
  cfg_rsp_ready_i prog_valid_i prog_data_i*}]
set sys_outputs [get_ports {port_evt_valid_o port_evt_data_o* port_in_ready_o cfg_ready_o \
  cfg_rsp_valid_o cfg_rsp_data_o* prog_ready_o}]
set_input_delay  -max $sys_io  -clock sys_clk $sys_inputs
set_input_delay  -min $in_min  -clock sys_clk $sys_inputs
set_output_delay -max $sys_io  -clock sys_clk $sys_outputs
set_output_delay -min $out_min -clock sys_clk $sys_outputs

# ------------------------------------------------------------------------------------------------
# xtal_clk ports: ALE, PROG, the three ports, the P0 pull-up mask and the expander nibble
# ------------------------------------------------------------------------------------------------
set xtal_outputs [get_ports {ale_o prog_o p0_o* p0_oe_o* p0_pullup_o* p1_o* p1_oe_o* p2_o* \
  p2_oe_o*}]
set_input_delay  -max $xtal_io -clock xtal_clk [get_ports exp_data_i*]
set_input_delay  -min $in_min  -clock xtal_clk [get_ports exp_data_i*]
set_output_delay -max $xtal_io -clock xtal_clk $xtal_outputs
set_output_delay -min $out_min -clock xtal_clk $xtal_outputs

# ------------------------------------------------------------------------------------------------
# conv_clk ports: channel select, sample/hold and trial code to the converter macro
# ------------------------------------------------------------------------------------------------
set conv_outputs [get_ports {adc_channel_o adc_sample_o adc_trial_o*}]
set_output_delay -max $conv_io -clock conv_clk $conv_outputs
set_output_delay -min $out_min -clock conv_clk $conv_outputs

# ------------------------------------------------------------------------------------------------
# Asynchronous inputs: delayed against the domain they are synchronized into, then cut
# ------------------------------------------------------------------------------------------------
set_input_delay -max $xtal_io -clock xtal_clk [get_ports {reset_i t0_i t1_i}]
set_input_delay -min $in_min  -clock xtal_clk [get_ports {reset_i t0_i t1_i}]
set_input_delay -max $conv_io -clock conv_clk [get_ports adc_comp_i]
set_input_delay -min $in_min  -clock conv_clk [get_ports adc_comp_i]
set_false_path -from [get_ports reset_i]    ;# asserts asynchronously and is released through a reset synchronizer in each domain
set_false_path -from [get_ports t0_i]       ;# asynchronous pin, enters a bit synchronizer in xtal_clk
set_false_path -from [get_ports t1_i]       ;# asynchronous pin, enters a bit synchronizer in xtal_clk
set_false_path -from [get_ports adc_comp_i] ;# comparator output, asynchronous, enters a bit synchronizer in conv_clk

# ------------------------------------------------------------------------------------------------
# Crossings: every crossing is a Gray pointer, a handshake with held data or a flag into a bit
# synchronizer, so each path only needs to arrive within the faster clock's period; clock
# latency is left out because the two clock trees have no relation. A bounded path is no
# clock-edge check, so the clock uncertainty does not apply to it: the setup margin is taken
# off each bound instead
# ------------------------------------------------------------------------------------------------
set sys_xtal  [expr {min($sys_period, $xtal_period) - $setup_margin}]
set sys_conv  [expr {min($sys_period, $conv_period) - $setup_margin}]
set xtal_conv [expr {min($xtal_period, $conv_period) - $setup_margin}]
set_max_delay $sys_xtal  -ignore_clock_latency -from [get_clocks sys_clk]  -to [get_clocks xtal_clk] ;# asynchronous clocks: bounds Gray-pointer skew and data settling at a synchronizer
set_max_delay $sys_xtal  -ignore_clock_latency -from [get_clocks xtal_clk] -to [get_clocks sys_clk]  ;# asynchronous clocks: bounds Gray-pointer skew and data settling at a synchronizer
set_max_delay $sys_conv  -ignore_clock_latency -from [get_clocks sys_clk]  -to [get_clocks conv_clk] ;# asynchronous clocks: no such path is expected, bounded all the same
set_max_delay $sys_conv  -ignore_clock_latency -from [get_clocks conv_clk] -to [get_clocks sys_clk]  ;# asynchronous clocks: no such path is expected, bounded all the same
set_max_delay $xtal_conv -ignore_clock_latency -from [get_clocks xtal_clk] -to [get_clocks conv_clk] ;# asynchronous clocks: handshake request and held data settle within one period
set_max_delay $xtal_conv -ignore_clock_latency -from [get_clocks conv_clk] -to [get_clocks xtal_clk] ;# asynchronous clocks: handshake request and held data settle within one period
set_false_path -hold -from [get_clocks sys_clk]  -to [get_clocks xtal_clk] ;# asynchronous clocks: no edge relation to hold against; crossing data is stable by protocol when sampled
set_false_path -hold -from [get_clocks xtal_clk] -to [get_clocks sys_clk]  ;# asynchronous clocks: no edge relation to hold against; crossing data is stable by protocol when sampled
set_false_path -hold -from [get_clocks sys_clk]  -to [get_clocks conv_clk] ;# asynchronous clocks: no edge relation to hold against; crossing data is stable by protocol when sampled
set_false_path -hold -from [get_clocks conv_clk] -to [get_clocks sys_clk]  ;# asynchronous clocks: no edge relation to hold against; crossing data is stable by protocol when sampled
set_false_path -hold -from [get_clocks xtal_clk] -to [get_clocks conv_clk] ;# asynchronous clocks: no edge relation to hold against; crossing data is stable by protocol when sampled
set_false_path -hold -from [get_clocks conv_clk] -to [get_clocks xtal_clk] ;# asynchronous clocks: no edge relation to hold against; crossing data is stable by protocol when sampled
