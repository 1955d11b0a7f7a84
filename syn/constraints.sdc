set clk_period 3125
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# PORT BUDGETS
# Block and instance outputs come from flops, apart from the paths with budgets
# of their own below and the valid bits of obj_o of gpf_halo_rx, an AND of
# three flops that keeps the default budget. A path that crosses a block edge
# is therefore cut into three shares of the period:
#   launching flop to its block pin     20%
#   wires and buffers between blocks    20%
#   receiving block logic to its flop   60%
# A block input therefore arrives at 40% of the period and a block output must
# leave by 20%, which is an output delay of 80%. At the instance ports an input
# arrives at 20% and an output must leave by 40%, which leaves 20% for the wires
# between a port and a block pin.
# An input holds for at least 2% of the period (62 ps) after its launching
# edge, and a block output is held for those 62 ps after its capturing edge,
# so the two sides of every path between blocks make the same assumption. At
# the instance ports the integrator gives the 62 ps on inputs, and outputs may
# change at the edge.
set design [current_design]
set inputs [delete_from_list [all_inputs] $clk_port]
set outputs [all_outputs]
if {$design eq "gpf_top"} {
  set input_max [expr {0.2 * $clk_period}]
  set output_max [expr {0.6 * $clk_period}]
} else {
  set input_max [expr {0.4 * $clk_period}]
  set output_max [expr {0.8 * $clk_period}]
}
set input_min [expr {0.02 * $clk_period}]
set output_min [expr {$design eq "gpf_top" ? 0 : -0.02 * $clk_period}]

# NEIGHBOUR CLOCK
# A neighbouring block launches and captures on a clock tree of its own, 120
# to 300 ps deep in our blocks after CTS. Block ports are timed against a
# virtual clock whose source latency is the shallowest of these trees, 4% of
# the period, so that our own tree does not use up the port budget. Against
# the ideal edge every block input needed hold buffers as deep as the whole
# tree. One latency serves setup and hold, because a range would be read as
# on-chip variation and hold every output for the deepest tree.
#
# On the chip the logic around the instance hangs on the same balanced tree as
# our own flops, so the instance ports are timed from the clock as it reaches
# a flop of the instance. The reference is the clock pin of the flop behind
# out_tvalid_o, found through the netlist because synthesis names it after
# the port or the register. After CTS its propagated arrival is the
# instance's insertion delay, and with an ideal clock it is the edge of clk_i.
set reference_pin {}
if {$design eq "gpf_top"} {
  set port_clock clk_i
  foreach pin [get_fanin -to [get_ports out_tvalid_o] -startpoints_only -flat] {
    if {[string match */CLK [get_full_name $pin]]} {
      lappend reference_pin $pin
    }
  }
  if {[llength $reference_pin] != 1} {
    error "constraints.sdc: out_tvalid_o does not come from exactly one flop"
  }
} else {
  set port_clock clk_neighbour
  create_clock -name $port_clock -period $clk_period
  set_clock_latency -source [expr {0.04 * $clk_period}] [get_clocks $port_clock]
}
proc port_delay {kind bound value ports} {
  global port_clock reference_pin
  set options [list -$bound $value -clock $port_clock]
  if {[llength $reference_pin] > 0} {
    lappend options -reference_pin $reference_pin
  }
  set_${kind}_delay {*}$options $ports
}

port_delay input max $input_max $inputs
port_delay input min $input_min $inputs
port_delay output max $output_max $outputs
port_delay output min $output_min $outputs

# APB ACCESS PHASE
# prdata_o and pslverr_o answer in the access phase from paddr_i and the other
# APB inputs without a register, so the APB master gets 20% each way at the
# instance and 30% at the register block, which leaves 40% for the read decode.
set apb_inputs [get_ports -quiet {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*}]
set apb_outputs [get_ports -quiet {prdata_o* pslverr_o}]
if {[llength $apb_outputs] > 0} {
  set apb_share [expr {$design eq "gpf_top" ? 0.2 : 0.3}]
  port_delay input max [expr {$apb_share * $clk_period}] $apb_inputs
  port_delay output max [expr {$apb_share * $clk_period}] $apb_outputs
}

# COMMIT DECISION
# commit_take_o of the cadence acts in its decision cycle without a register.
# It must leave the cadence by 65% of the period and reaches the register block
# at 70%, which leaves 30% for the commit_now_d logic there.
set take_output [get_ports -quiet commit_take_o]
if {[llength $take_output] > 0} {
  port_delay output max [expr {0.35 * $clk_period}] $take_output
}
set take_input [get_ports -quiet commit_take_i]
if {[llength $take_input] > 0} {
  port_delay input max [expr {0.7 * $clk_period}] $take_input
}

# SOURCE MUX
# The link ports pass the source mux of gpf_spy_link on their way to the
# receivers' input flops, with no register, so that playback adds no cycle.
# The period is split as:
#   instance port valid                     20%
#   wires from the port to gpf_spy_link     10%
#   source mux                              20%
#   wires from gpf_spy_link to gpf_link_rx  10%
#   receiver input logic to its flop        40%
set mux_inputs [get_ports -quiet {port_tdata_i* port_tvalid_i port_tlast_i port_tuser_i}]
set mux_outputs [get_ports -quiet {rx_tdata_o* rx_tvalid_o rx_tlast_o rx_tuser_o}]
if {[llength $mux_outputs] > 0} {
  port_delay input max [expr {0.3 * $clk_period}] $mux_inputs
  port_delay output max [expr {0.5 * $clk_period}] $mux_outputs
}
if {$design eq "gpf_link_rx"} {
  port_delay input max [expr {0.6 * $clk_period}] [get_ports {tdata_i* tvalid_i tlast_i tuser_i}]
}

# EXCHANGE GROUPS
# An instance's output group is wired straight to the input groups of its
# neighbours, which run on the same balanced clock tree, so the group has one
# budget from the sending flop in gpf_regionizer to the input flops of
# gpf_halo_rx in the neighbour:
#   sending flop to its block pin            20%   (625 ps)
#   wires to the instance output pin         12%   (valid by 1,000 ps)
#   wires between the instances              16%   (valid by 1,500 ps)
#   wires from the instance input pin        12%   (valid by 1,875 ps)
#   receiving block logic to its flop        40%
# Between the instances the output group is held 20 ps past the edge, and the
# input group is held for the same 20 ps, which covers the receiving flops'
# hold time at BC. gpf_halo_rx assumes only those 20 ps too, because the wires
# from the instance pin to its block pin can only add to them.
set halo_outputs [get_ports -quiet halo_*_o*]
set halo_inputs [get_ports -quiet {halo_minus_*_i* halo_plus_*_i*}]
if {$design eq "gpf_top"} {
  port_delay output max [expr {0.68 * $clk_period}] $halo_outputs
  port_delay output min -20 $halo_outputs
  port_delay input max [expr {0.48 * $clk_period}] $halo_inputs
  port_delay input min 20 $halo_inputs
} elseif {$design eq "gpf_halo_rx"} {
  port_delay input max [expr {0.6 * $clk_period}] [get_ports halo_i*]
  port_delay input min 20 [get_ports halo_i*]
}

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx4f_ASAP7_75t_R -pin Y $inputs
set_load 4 $outputs
