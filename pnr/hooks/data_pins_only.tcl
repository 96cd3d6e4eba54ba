# Data pins only before the reset tree
# Synthesis leaves the synchronized reset as one unbuffered net to some 20,000 clear pins, and the
# repair after global placement builds its tree. Until then its recovery slack is meaningless, so
# we cut the asynchronous pins out of timing to keep floorplan repair and timed placement on the
# data paths. time_resets.tcl takes the exception back before the clock tree.
set_false_path -to [all_registers -async_pins]
