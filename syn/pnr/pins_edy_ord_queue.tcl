# Pins of the ordering queue
# The far side's down flag reaches oq_tx_post_valid through one gate, with 10%
# of the period between the two port budgets. Placed apart, the two pins put a
# repeated wire across the die on that path (-248.8 ps at WC after the clock
# tree), so they sit side by side on one edge.
set_io_pin_constraint -group -order -pin_names {err_oq_far_down oq_tx_post_valid}
