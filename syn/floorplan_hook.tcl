# Floorplan hook

# Skip the setup repair of the floorplan stage
# Before placement the wires are estimated from fan-out alone and no net is
# buffered yet, so the reset and enable nets of thousands of registers show
# misses of about 29 ns at some 27,600 endpoints. A repair against that
# estimate works on misses that placement's buffering removes, and it held the
# floorplan stage for a long time. Setup is repaired after the clock tree is
# built and again after global routing.
proc repair_timing_helper {args} {
  puts "floorplan hook: setup repair before placement skipped"
}
