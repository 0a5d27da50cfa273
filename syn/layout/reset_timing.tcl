# The constraints leave the clear pins untimed while their nets have no
# buffers. Placement has built the reset tree by now, so recovery and removal
# are timed, and repaired, from here on.
unset_path_exceptions -to [all_registers -async_pins]
