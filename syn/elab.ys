# ============================================================================
# elab.ys : structural checks after read_slang
# ============================================================================

# read_slang has already lowered every process, and running proc again costs
# minutes on the full preset for no change.
opt_clean

# Loops and drivers
check -assert

# Latches
# The clock-gate cell model is the one place a latch is intended. Any other
# latch cell fails the run, wherever read_slang placed it after flattening.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH* %u %u %u a:src=*asap7_icg.sv:* %d
