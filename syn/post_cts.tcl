# Hold repair after the clock tree

# Finish hold repair past the stock limit of buffers, 20% of the cells. Parts that take wide
# beats straight into registers need a chain of buffers on every input bit, because the min
# input delay is counted from the ideal clock while their flops see it after a tree of 300 to
# 470 ps, and the stock repair stops before all of them are buffered
repair_timing -hold \
  -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent 60 \
  -verbose

# Place the new buffers
detailed_placement
check_placement -verbose
