# Timing repair after clock tree synthesis

# Repair as the stock step does, with a higher cap on inserted buffers.
# Runs with many RAM macros need more than the default 20 % in hold
# buffers, because the macro libraries ask 50 ps of hold at the fast
# corner as well.
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -repair_tns $::env(TNS_END_PERCENT) \
  -max_buffer_percent $::env(FSH_HOLD_BUFFER_PERCENT) -verbose

detailed_placement
check_placement -verbose
