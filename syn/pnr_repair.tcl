# Every timing repair may add as many buffers as the design has instances, against the
# default of 20 percent. A unit's inputs start 40 ps after the ideal clock edge while its
# flops and macros see the propagated clock, so each input bit of a wide port needs a
# chain of hold buffers.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
