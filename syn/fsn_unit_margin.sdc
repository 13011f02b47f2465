# times in ps and loads in fF, the units of the asap7 libraries
set clock_period 2222
set port_delay 1111
set port_delay_min 50
set block_delay_max 660
set block_delay_min 50
set registered_delay 550
set event_delay 600
set request_delay 600
set port_load 2

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# port budgets
# A port between two units has half the period on each side, so a path from a register
# of one unit through logic on both sides to a register of the next still fits in one
# cycle when both units meet their budgets.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk_i -max $port_delay $inputs
set_input_delay -clock clk_i -min $port_delay_min $inputs
set_output_delay -clock clk_i -max $port_delay $outputs
set_output_delay -clock clk_i -min 0 $outputs

# The pass, control and state ports come straight from registers of the command front end
# and the tile scheduler, the ready of the rasterizer's skid register from that register,
# the depth requests from the operation registers of quad ordering, the depth answers from
# the head registers of their queues and the event counts from a register of the top. The reader has
# all of the period but their clock-to-output time and fan-out, and the driver has only
# that time.
set registered_inputs [get_ports -quiet {ctrl_i* pass_i* state_i* rstate_i* events_i* setup_ready_i*
  zs_req_valid_i* zs_req_i* zs_rsp_valid_i* zs_rsp_i*}]
set registered_outputs [get_ports -quiet {ctrl_o* pass_o* state_o* rstate_o* setup_ready_o*
  zs_req_valid_o* zs_req_o* zs_rsp_valid_o* zs_rsp_o*}]
if {[llength $registered_inputs] > 0} {
  set_input_delay -clock clk_i -max $registered_delay $registered_inputs
}
if {[llength $registered_outputs] > 0} {
  set_output_delay -clock clk_i -max [expr {$clock_period - $registered_delay}] $registered_outputs
}

# The top merges the event counts of all units with a few small adds and registers them, so an
# event output has the period but the merge.
set event_outputs [get_ports -quiet {events_o*}]
if {[llength $event_outputs] > 0} {
  set_output_delay -clock clk_i -max $event_delay $event_outputs
}

# The AXI master takes a read request straight into the hold register of its client, the
# rasterizer a triangle into its load or skid register and quad ordering a beat into its skid
# buffer. These outputs have the period but that register's setup and the wire.
set request_outputs [get_ports -quiet {rd_req_valid_o* rd_req_o* setup_valid_o* setup_o*
  beat_valid_o* beat_o*}]
set request_inputs [get_ports -quiet {rd_req_valid_i* rd_req_i* setup_valid_i* setup_i*
  beat_valid_i* beat_i*}]
if {[llength $request_outputs] > 0} {
  set_output_delay -clock clk_i -max $request_delay $request_outputs
}
if {[llength $request_inputs] > 0} {
  set_input_delay -clock clk_i -max [expr {$clock_period - $request_delay}] $request_inputs
}

# Ports of the block keep the budgets that the whole builds give them.
set block_inputs [get_ports -quiet {cmd_valid_i* cmd_i* apb_req_i* vertex_valid_i* vertex_i*
  disp_ready_i* ret_valid_i* ret_i* axi_rsp_i*}]
set block_outputs [get_ports -quiet {cmd_ready_o* apb_rsp_o* irq_o* abort_o* vertex_ready_o*
  disp_valid_o* disp_o* ret_ready_o* axi_req_o*}]
if {[llength $block_inputs] > 0} {
  set_input_delay -clock clk_i -max $block_delay_max $block_inputs
}
if {[llength $block_outputs] > 0} {
  set_output_delay -clock clk_i -max $block_delay_max $block_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load $port_load $outputs

# In a unit, rst_ni is the synchronized reset of the top, which comes from a
# register and drives the asynchronous pins of the unit's reset registers, so
# its release is timed like any registered input by the recovery and removal
# checks.
set reset_input [get_ports -quiet rst_ni]
if {[llength $reset_input] > 0} {
  set_input_delay -clock clk_i -max $registered_delay $reset_input
  set_input_delay -clock clk_i -min $port_delay_min $reset_input
}

# margin check
# A unit run under these constraints must still meet the clock with a tenth of the period
# to spare, because a unit that meets by a few picoseconds alone misses inside a whole
# build, whose fan-out, wires and run-to-run spread a unit run does not see.
set margin 222
set_clock_uncertainty -setup $margin [get_clocks clk_i]

# A registered output drives its port from a register through a gate at most, and the receiver
# meets the margin on the rest of the path, so the margin is taken off the receiver's side of
# such a boundary alone and the driver keeps all of its budget.
if {[llength $registered_outputs] > 0} {
  set_output_delay -clock clk_i -max [expr {$clock_period - $registered_delay - $margin}] \
    $registered_outputs
}
