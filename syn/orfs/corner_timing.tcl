# Setup and hold slack of every path group of a routed unit at each corner, from its final
# netlist and parasitics

# Inputs from the environment

set results $env(UNIT_RESULTS)
set top $env(UNIT_TOP)
set slow_libs $env(SLOW_LIBS)
set fast_libs $env(FAST_LIBS)

define_corners slow fast
foreach lib $slow_libs {
  read_liberty -corner slow $lib
}
foreach lib $fast_libs {
  read_liberty -corner fast $lib
}
read_verilog $results/6_final.v
link_design $top
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

foreach corner {slow fast} {
  foreach check {max min} {
    puts "$corner $check"
    report_checks -path_delay $check -scenes $corner -format slack_only -digits 3
  }
}

# Ten worst setup paths at the slow corner, all paths and register to register alone
report_checks -path_delay max -scenes slow -group_path_count 10 -digits 3 > $env(UNIT_PATHS)
report_checks -path_delay max -scenes slow -group_path_count 10 -digits 3 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] > $env(UNIT_PATHS_INTERNAL)
