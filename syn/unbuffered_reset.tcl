# Resets reach thousands of flops through one unbuffered net until the resizer
# runs after global placement, so recovery and removal wait until then. The
# flow sources this file inside a procedure, hence the global name.
set ::sta_recovery_removal_checks_enabled 0
