# Repair after the clock tree with a larger buffer allowance

# Repair setup and hold, then legalize the inserted buffers
repair_timing_helper -max_buffer_percent $::env(GBF_REPAIR_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
