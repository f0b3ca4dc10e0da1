include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# resets are timed here, since the flow buffers them after placement
export SDC_FILE = $(REPO)/syn/pnr.sdc

# macros take much of each block, so the core is sized loosely and placement kept open
# at 40 % the core of these blocks is lower than their fakeram7_2048x39 (166.6 um)
ifeq ($(DESIGN_NICKNAME),zk_ts_small)
export CORE_UTILIZATION ?= 20
endif
# zk_demap of the small build has one such macro, which a tall core holds at 40 %
ifeq ($(DESIGN_NICKNAME),zk_demap_small)
export CORE_ASPECT_RATIO ?= 2.5
endif
# The router spends its time and memory on the power grid and rows of the whole core,
# which in these blocks is mostly empty, so zk_tmcc gets a tall core just above its two
# macros instead of a low utilization.
ifeq ($(DESIGN_NICKNAME),zk_tmcc_large)
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO ?= 2
endif
# the macro placer sets the ten macros of zk_vit in one row, so its core is wide and
# just taller than them
ifeq ($(DESIGN_NICKNAME),zk_vit_large)
export CORE_UTILIZATION ?= 60
export CORE_ASPECT_RATIO ?= 0.65
endif
# the macro placer set two zk_demap macros 4 um apart, and a clock buffer that CTS put
# in that channel could not be legalized, so the channels get room for rows
ifeq ($(DESIGN_NICKNAME),zk_demap_large)
export MACRO_PLACE_HALO = 5 5
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# every failing endpoint is repaired, but the last-gasp pass is skipped for run time,
# because every unit leaves synthesis with over 400 ps of setup slack
export TNS_END_PERCENT = 100
export SKIP_LAST_GASP = 1

# Hold is repaired after clock tree synthesis and global routing only, so both repairs
# aim above the constraint by a margin for the wires of the detailed route, which took
# about 10 ps on a gated-clock path of zk_regs.
export HOLD_SLACK_MARGIN ?= 15
