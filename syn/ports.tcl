# usage: make -C syn ports TOP=<module> after make -C syn unit TOP=<module>
set top $::env(TOP)
set run $::env(RUN)
set platform $::env(PLATFORM_DIR)

source $platform/liberty_suppressions.tcl
foreach lib [concat [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
    [glob $platform/lib/NLDM/fake*.lib]] {
  read_liberty $lib
}
read_db $run/results/asap7/$top/base/1_synth.odb
read_sdc $run/results/asap7/$top/base/1_synth.sdc
set ::sta_recovery_removal_checks_enabled 0

set ins [all_inputs -no_clocks]
set outs [all_outputs]

puts "== port to port"
report_checks -path_delay max -from $ins -to $outs -group_path_count 100000 \
  -endpoint_path_count 1 -format end -digits 1
puts "== port to register"
report_checks -path_delay max -from $ins -to [all_registers -data_pins] \
  -group_path_count 100000 -endpoint_path_count 1 -format end -digits 1
puts "== register to port"
report_checks -path_delay max -from [all_registers] -to $outs -group_path_count 100000 \
  -endpoint_path_count 1 -format end -digits 1
puts "== register to register"
report_checks -path_delay max -from [all_registers] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
