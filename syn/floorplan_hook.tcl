# Floorplan hook

# Skip the setup repair of the floorplan stage
# Before placement the wires are estimated from fan-out alone and no net is
# buffered yet, so the reset and enable nets of thousands of registers show
# misses of about 29 ns at some 27,600 endpoints. Repair against that estimate
# takes hours and only sizes cells for wires that placement buffers anew. Setup
# is repaired after placement, after the clock tree and after global routing.
proc repair_timing_helper {args} {
  puts "floorplan hook: setup repair before placement skipped"
}
