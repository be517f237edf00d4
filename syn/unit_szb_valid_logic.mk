# Szolnok-BF floorplan of the validator's own logic

# The part registers every signal between the validator's parts, so most of
# its 1,800 registers take an input of another part, and the hold repair
# after the clock tree more than doubles its cells. In the core sized for
# its 3,900 pins one track apart, the global route overflowed at the pins.
# A core of 14 % utilization gives the pins the flow's spacing of two
# tracks, and sink clusters of up to 60 registers within 100 um keep the
# register tree short. The hold repair takes up to three passes, and the
# memory share counts the hold buffers.
override CORE_UTILIZATION = 14
override PLACE_PINS_ARGS =
export SZB_HOLD_REPAIR_PASSES = 3
export CTS_CLUSTER_SIZE = 60
export CTS_CLUSTER_DIAMETER = 100
export SZB_LAYOUT_MEMORY_GB = 10
