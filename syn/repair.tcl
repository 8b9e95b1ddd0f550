# Timing repair limits

# Let timing repair add as many buffers as the unit has cells
# (PNR_MAX_BUFFER_PERCENT). The flow's default of 20 percent stops the hold
# repair of units whose inputs feed flops: every input arrives 20 ps after
# the ideal clock edge, while the capturing flop's clock comes after the
# clock tree, so each such path needs about 170 ps of buffers.
if { [info procs repair_timing_helper_base] == "" } {
  rename repair_timing_helper repair_timing_helper_base
}
proc repair_timing_helper { args } {
  repair_timing_helper_base {*}$args -max_buffer_percent $::env(PNR_MAX_BUFFER_PERCENT)
}
