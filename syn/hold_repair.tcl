# Hold repair after the clock tree without the default cap on buffers

# Most registers of the learn queue load straight from its input pins, so
# nearly every one needs hold buffers, more than the repair's default share
# of the design, and the repair stopped at that cap with ends still failing.
repair_timing -hold -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
