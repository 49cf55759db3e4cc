# Clock uncertainty with a propagated clock

# Lower the uncertainty before the tree is built, so that the repair inside
# clock tree synthesis already uses it. Setup keeps 50 ps for the jitter of
# the clock source and a margin, and hold keeps 10 ps. The skew is now in the
# clock arrival of every flop and macro.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]
puts "cts_uncertainty: setup 50 ps, hold 10 ps"
