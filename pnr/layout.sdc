# The unit constraints take port delays from the ideal clock edge. After the
# clock tree is built, the registers of the unit see the tree's latency, and
# hold repair would pad every input by that latency. Every port delay is
# therefore taken from the clock pin of one register of the unit, which
# follows the propagated latency and is zero while the clock is ideal.
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set port_reference [lindex [lsort $clock_pins] 0]

rename set_input_delay unit_set_input_delay
rename set_output_delay unit_set_output_delay
proc set_input_delay {args} {
  unit_set_input_delay -reference_pin [get_pins $::port_reference] {*}$args
}
proc set_output_delay {args} {
  unit_set_output_delay -reference_pin [get_pins $::port_reference] {*}$args
}

source $::env(PNR_UNIT_SDC)

rename set_input_delay {}
rename set_output_delay {}
rename unit_set_input_delay set_input_delay
rename unit_set_output_delay set_output_delay
