# Exceptions for timing before layout, read after gd_switch.sdc

# The reset release is timed once layout has built the reset tree. Before that a single unbuffered
# net from the synchronizer reaches every register, so we time the data pins only, as the unit
# runs do with their reset port.
set_false_path -to [all_registers -async_pins]
