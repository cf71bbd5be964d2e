# Layout of the reduced-size top on ASAP7

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_ROOT := $(abspath $(PNR_DIR)/..)
PNR_BUILD ?= $(PNR_ROOT)/build/pnr

export PLATFORM = asap7
export DESIGN_NAME = ard_top
export DESIGN_NICKNAME = ard_top_reduced

# Start from the netlist of synthesis, constrained by the synthesis SDC
export SYNTH_NETLIST_FILES ?= $(PNR_BUILD)/synth/ard_top.v
export SDC_FILE = $(PNR_ROOT)/syn/ard_top.sdc

# Keep the unit modules of the netlist, so that the routed netlist can be
# proved equal to its RTL unit by unit
export OPENROAD_HIERARCHICAL = 1

# RAM macros
PNR_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# Spread the pins over the sides of io.tcl, half a micron apart at least
export IO_CONSTRAINTS = $(PNR_DIR)/io.tcl
export PLACE_PINS_ARGS = -min_distance 0.5
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Place without timing, which is repaired after the clock tree, because the
# timing-driven passes of global placement take most of the run at this size
export GPL_TIMING_DRIVEN = 0

# Timing repair
# Keep the logic of synthesis, with its inverters and pins. The repairs
# otherwise rebuild cones across unit ports, and in one kept-module layout
# they dropped the inverters behind eight hash_salt registers of u_ctl and
# left u_hash reading nets with no driver.
export SKIP_PIN_SWAP = 1

# Repair hold 15 ps past zero on the estimates of the clock tree and global
# routing (in ps, as the kit's libraries), because the extracted wires of
# routed layouts took 10 ps and more of hold from paths that met there. A
# hold repair on the routed wires follows and closes the rest, so a larger
# margin would only pad the many register paths that just meet.
export HOLD_SLACK_MARGIN = 15

# Setup is repaired to zero slack, since the clock uncertainty of the
# constraints already holds its margin
export SETUP_SLACK_MARGIN = 0

# Time the paths from aresetn from the clock tree on. The hook of each step
# from there runs this script, which takes the reset's false path out of the
# constraints once placement has buffered the reset net.
export PNR_RESET_TCL = $(PNR_DIR)/reset_paths.tcl

# Record the sign-off figures at the end
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
