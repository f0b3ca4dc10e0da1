include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# resets are timed here, since the flow buffers them after placement
export SDC_FILE = $(REPO)/syn/pnr.sdc

# macros take much of each block, so the core is sized loosely and placement kept open
# at 40 % the core of these blocks is lower than their fakeram7_2048x39 (166.6 um)
ifeq ($(DESIGN_NICKNAME),zk_ts_small)
export CORE_UTILIZATION ?= 20
endif
ifeq ($(DESIGN_NICKNAME),zk_tmcc_large)
export CORE_UTILIZATION ?= 25
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# every failing endpoint is repaired, but the last-gasp pass is skipped for run time,
# because every unit leaves synthesis with over 400 ps of setup slack
export TNS_END_PERCENT = 100
export SKIP_LAST_GASP = 1

# hold is repaired after clock tree synthesis and global routing only, so those
# repairs leave a margin for the detailed route's parasitics. At 20 ps the repair
# of zk_tmcc ran into the buffer limit (3,314 buffers) at clock tree synthesis.
# zk_regs lost 10 ps of hold slack in detailed routing on a gated-clock path at 8 ps
ifeq ($(DESIGN_NICKNAME),zk_regs_large)
export HOLD_SLACK_MARGIN ?= 20
endif
export HOLD_SLACK_MARGIN ?= 8
