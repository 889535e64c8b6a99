# Layout of hek_top on IHP SG13G2, read by the stock OpenROAD flow

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export DESIGN_NAME = hek_top
export DESIGN_NICKNAME = hek_top
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(filter %.sv,$(addprefix $(RTL_DIR)/,$(notdir $(file < $(RTL_DIR)/hek_top.f))))
export SDC_FILE = $(SYN_DIR)/hek.sdc

# Corners
export CORNERS = slow fast

# Floorplan
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.62

# Timing repair
# The hold margin is kept at 0.1 ns on top of the clock uncertainty. At 0.2 ns the
# fast corner still passed, but hold buffers added another 49,000 um2 of cells.
export HOLD_SLACK_MARGIN = 0.1
export TNS_END_PERCENT = 100

# Per-corner slack, port budgets and wiring for the layout check
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl

# Decap cells break rule M1.b of the kit's DRC deck, so only plain fillers are placed.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
