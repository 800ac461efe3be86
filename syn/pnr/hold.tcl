# Hold repair after the clock tree
# A unit laid out alone registers thousands of port bits at once, and the hold
# buffers they need pass the flow's default limit of 20 percent of the cells.
repair_timing -hold -max_buffer_percent 60 -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
