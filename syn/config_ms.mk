export DESIGN_NAME = ptd_top_ms
export DESIGN_NICKNAME = ms
PTD_BUILD = ms

# Global placement of this build ran out of memory twice with the settings of S4, so the settings below
# trade wire length for memory. No logic is removed.

# A die with 38% of its core taken by cells and macros, against 45% on S4, so that the cells can be spread
# without the routability mode below.
export CORE_UTILIZATION = 38

# A lower density target spreads the cells further over the larger core, which leaves room for the routes
# that the routability mode would otherwise make.
export PLACE_DENSITY = 0.50

# The timing mode times the whole design and buffers and sizes it inside the placement loop, which holds a
# second copy of the timing graph. Timing is repaired after placement, behind the clock tree and after global
# routing instead.
export GPL_TIMING_DRIVEN = 0

# The routability mode routes the whole design globally at each of its checks and keeps the congestion maps
# beside the placer's own grid.
export GPL_ROUTABILITY_DRIVEN = 0

include $(dir $(DESIGN_CONFIG))ptd_layout.mk
