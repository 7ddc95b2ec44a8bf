# Reset pins timed from the clock tree on

# Turn on recovery and removal checks now that placement has buffered the reset net. The
# constraints written after this step no longer hold the off setting, so later steps keep them.
set ::sta_recovery_removal_checks_enabled 1
