# Resets reach thousands of flops through one unbuffered net until the resizer
# runs after global placement, so recovery and removal wait until then.
set sta_recovery_removal_checks_enabled 0
