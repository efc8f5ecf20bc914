# Timing of the synthesized netlist

# Liberty warnings of the PDK cells, as the flow suppresses them
suppress_msg 1212

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Report with no wire load and an ideal clock, as the netlist comes from synthesis
puts "== Setup summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== Hold summary"
report_worst_slack -min -digits 1

puts "== Worst setup endpoints"
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format end -digits 1

puts "== Worst setup paths"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1

puts "== Failing setup endpoints"
report_checks -path_delay max -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
  -format end -digits 1 > $::env(STA_FAILING)

puts "== Worst hold paths"
report_checks -path_delay min -group_path_count 3 -digits 1

puts "== Unconstrained endpoints"
check_setup -verbose
