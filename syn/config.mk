EEL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
EEL_RTL := $(EEL_ROOT)/rtl

export PLATFORM = asap7
# a unit can be synthesized alone with EEL_TOP and EEL_PARAMS
EEL_TOP ?= eel_core
EEL_PARAMS ?= NUM_THREADS 4 NUM_GPRS 32
export EEL_TOP
export DESIGN_NAME = $(EEL_TOP)
export DESIGN_NICKNAME = $(EEL_TOP)

# sources from the shared file list
export VERILOG_FILES = $(addprefix $(EEL_RTL)/,$(filter %.sv,$(shell cat $(EEL_RTL)/eel_core.f)))
export VERILOG_INCLUDE_DIRS = $(EEL_RTL)
export VERILOG_DEFINES = -D SYNTHESIS
export VERILOG_TOP_PARAMS = $(EEL_PARAMS)
export SDC_FILE = $(EEL_ROOT)/syn/constraint.sdc
export EEL_SYN = $(EEL_ROOT)/syn

# front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Keep every unit as its own module so that cells can be counted per unit.
# Units below the platform keep size would be flattened into the top.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

# The register file is built from flops, not inferred as a RAM.
export SYNTH_MEMORY_MAX_BITS = 8192

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout runs unit by unit (make pnr), each unit at the size below. The full
# core, the full-size register file and eel_fetch at four threads are too
# large for the router here.
EEL_LAYOUT_PARAMS_eel_regfile = NUM_THREADS 2 NUM_GPRS 16
EEL_LAYOUT_PARAMS_eel_xu = SLOT 0
EEL_LAYOUT_PARAMS_eel_du = PORT 0
EEL_LAYOUT_PARAMS_eel_fetch = NUM_THREADS 1
EEL_LAYOUT_PARAMS_eel_sched = NUM_THREADS 4
EEL_LAYOUT_PARAMS_eel_flow = NUM_THREADS 4
EEL_LAYOUT_PARAMS_eel_ctl = NUM_THREADS 4
# The S select and R packet register of eel_fetch are laid out alone as well.
# The module has no parameters and is always built for four threads.
EEL_LAYOUT_PARAMS_eel_fetch_issue =
# The largest bypass port of eel_regfile is laid out alone at full size, with
# the parameters of u_regfile.g_slot[0].g_opnd[0].g_half[0].g_port.u_bypass,
# which has no fixed id bits. The reg_id_t masks are given as decimal numbers,
# because the flow passes each value to the front end as it is written.
EEL_LAYOUT_PARAMS_eel_bypass = NUM_GPRS 32 NUM_LANES 6 NUM_PAIRS 4 FIXED_MASK 0 FIXED_BITS 0

# Units with more ports than the die edge holds at the default two tracks
# apart place their pins one track apart, or take a larger die.
EEL_LAYOUT_UTIL_eel_sched = 20
EEL_LAYOUT_PINS_eel_flow = -min_distance 1 -min_distance_in_tracks
EEL_LAYOUT_PINS_eel_fetch = -min_distance 1 -min_distance_in_tracks

# The register file's detailed routing still had 15376 violations after three
# passes at 50% utilization and a placement density of 0.60, so its cells are
# spread over a larger die to lower the routing demand per area.
EEL_LAYOUT_UTIL_eel_regfile = 35
EEL_LAYOUT_DENSITY_eel_regfile = 0.50

# The edge of the register file's die for 35% utilization holds its 3326 port
# bits at the default spacing of two tracks. With the common repair a layout
# at 35% ended with 24 slew violations and -17.0 ps of setup at WC, so its
# repair overfixes slew and capacitance by 20% and aims 60 ps past zero for
# setup, which leaves room for the slack that detailed routing takes back.
EEL_LAYOUT_SLEW_MARGIN_eel_regfile = 20
EEL_LAYOUT_CAP_MARGIN_eel_regfile = 20
EEL_LAYOUT_SETUP_MARGIN_eel_regfile = 60

# eel_fetch_issue has 2946 ports on 511 um2 of cells. The edge of a die for
# 50% utilization has about 2840 tracks, too few even one track apart, so its
# pins are placed one track apart on a die for 25% utilization, whose edge
# has 3935 tracks.
EEL_LAYOUT_UTIL_eel_fetch_issue = 25
EEL_LAYOUT_PINS_eel_fetch_issue = -min_distance 1 -min_distance_in_tracks

# eel_bypass has 2491 ports on 333 um2 of cells. The edge of a die for 50%
# utilization has about 2330 tracks, too few even one track apart, so its pins
# are placed one track apart on a die for 25% utilization, whose edge has 3210
# tracks.
EEL_LAYOUT_UTIL_eel_bypass = 25
EEL_LAYOUT_PINS_eel_bypass = -min_distance 1 -min_distance_in_tracks

# OpenSTA on more than one thread finds no path from some inputs of eel_bypass
# to its outputs under the pass-through limits. On the global-route database
# of one layout, one thread timed id_i[0] to value_o[13] at -1003.5 ps through
# a chain of ten placement buffers, while two and four threads found no path
# for that pair and gave -10.4 ps as the worst slack. The repair of such a
# run never sees the path, so every stage of eel_bypass runs on one thread.
EEL_LAYOUT_ONE_THREAD = eel_bypass

ifeq ($(EEL_LAYOUT),1)
export EEL_LAYOUT
ifneq ($(filter $(EEL_TOP),$(EEL_LAYOUT_ONE_THREAD)),)
override NUM_CORES := 1
endif
EEL_PARAMS := $(EEL_LAYOUT_PARAMS_$(EEL_TOP))
export PLACE_PINS_ARGS = $(EEL_LAYOUT_PINS_$(EEL_TOP))

# Timing repair aims 20 ps past zero, because detailed routing and the
# extracted parasitics take some slack back after the last repair.
export SETUP_SLACK_MARGIN = $(or $(EEL_LAYOUT_SETUP_MARGIN_$(EEL_TOP)),20)
export HOLD_SLACK_MARGIN = 20
ifneq ($(EEL_LAYOUT_SLEW_MARGIN_$(EEL_TOP)),)
export SLEW_MARGIN = $(EEL_LAYOUT_SLEW_MARGIN_$(EEL_TOP))
endif
ifneq ($(EEL_LAYOUT_CAP_MARGIN_$(EEL_TOP)),)
export CAP_MARGIN = $(EEL_LAYOUT_CAP_MARGIN_$(EEL_TOP))
endif

# the skew estimate of the clock uncertainty ends with clock tree synthesis
export POST_CTS_TCL = $(EEL_ROOT)/syn/post_cts.tcl

# The timing repair of the clock tree stage runs before POST_CTS_TCL, with the
# skew estimate and pass-through limits that lack the clock latency, so the
# repair is left to global routing, which sees the final constraints.
export SKIP_CTS_REPAIR_TIMING = 1

# The flow copies the constraints when it synthesizes the unit and does not
# see the budget table, so a new table starts the unit again from synthesis.
$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)/$(or $(FLOW_VARIANT),base)/clock_period.txt: \
  $(EEL_ROOT)/syn/budgets.tcl
endif

# floorplan and placement
export CORE_UTILIZATION = $(or $(EEL_LAYOUT_UTIL_$(EEL_TOP)),50)
export PLACE_DENSITY = $(or $(EEL_LAYOUT_DENSITY_$(EEL_TOP)),0.60)
