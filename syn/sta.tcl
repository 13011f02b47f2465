# sta -no_init -exit syn/sta.tcl, with STA_LIBS, STA_NETLIST, STA_TOP, STA_SDC, STA_OUT and
# STA_PATHS in the environment

foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

# The asynchronous resets are unbuffered until layout, so their recovery and removal
# checks are left to the timing after the clock tree. Data pins are timed in full.
set sta_recovery_removal_checks_enabled 0

set out $env(STA_OUT)
report_checks -path_delay max -group_path_count $env(STA_PATHS) -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $out/paths.txt
report_worst_slack -max -digits 1 > $out/worst.txt
report_tns -digits 1 > $out/tns.txt
