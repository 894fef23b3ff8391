# ============================================================================
# config.mk : OpenROAD flow settings for one unit
# ============================================================================

# UNIT names the module, PRESET the configuration (mid, full, or formal for
# a unit laid out at reduced size). The same
# file serves make synth and make pnr.

ELH_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ELH_ROOT    := $(patsubst %/,%,$(dir $(ELH_SYN_DIR)))

UNIT   ?= elh_out_port
PRESET ?= mid

ifeq ($(filter $(PRESET),mid full formal),)
  $(error unknown preset '$(PRESET)')
endif

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(PRESET)

# The file lists nest one level deep, with paths relative to the repository.
ELH_FILE_LIST := $(shell cd $(ELH_ROOT) && awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/elh.f)

# The whole-top netlist test synthesizes a wrapper of elh_top (make gate-top)
ELH_EXTRA_FILES_elh_gate_top = $(ELH_SYN_DIR)/elh_gate_top.sv

export VERILOG_FILES      = $(addprefix $(ELH_ROOT)/,$(ELH_FILE_LIST)) $(ELH_EXTRA_FILES_$(UNIT))
ELH_PRESET_DEFINE_full   = -D ELH_PRESET_FULL
ELH_PRESET_DEFINE_formal = -D ELH_PRESET_FORMAL

export VERILOG_DEFINES    = $(ELH_PRESET_DEFINE_$(PRESET))
export SDC_FILE           = $(ELH_SYN_DIR)/elh.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Row and column buffers (elh_vc_buf, 16 flits of 281 bits) are flops by
# design, because they take a read and a write every cycle, so the limit is
# raised just past their size. The RAM wrapper still maps anything above
# 4,096 bits onto macros.
export SYNTH_MEMORY_MAX_BITS = 4608


# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------

ELH_MACROS = fakeram_512x8 fakeram7_64x21 fakeram7_128x64 fakeram7_256x32 fakeram7_64x256 \
             fakeram7_256x256

export CORNER           = WC
export CORNERS          = WC BC
export ADDITIONAL_LEFS  = $(foreach macro,$(ELH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(ELH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# The row bus is pin bound (5,786 pins at the mid preset), so its die is sized
# for the pin ring and not for its cells.
ELH_UTILIZATION_elh_row = 12
export CORE_UTILIZATION  ?= $(or $(ELH_UTILIZATION_$(UNIT)),40)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
export TNS_END_PERCENT    = 100

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# The clock tree stage repairs hold to zero slack, and the repair on
# global-route parasitics keeps a 10 ps margin by default, because routing
# took up to 8 ps off the fast corner in most units. A 20 ps margin was tried
# and ran into the hold buffer limit in elh_in_port and elh_out_port with
# every slack already positive. With the boundary counted from the clock at
# the unit's flops, thousands of input flops end within 20 ps of hold, and the
# repair adds about 35 buffers a minute. The clock tree stage keeps no margin,
# because it starts with hundreds of failing endpoints and a 5 ps margin there
# ran out of hold buffers in an earlier layout.
# The column unit's detailed routing takes up to 13 ps off its fast corner
# after that repair, so it keeps a 20 ps margin. The register block's took
# 19.3 ps of a 15 ps margin into the write data of a counter RAM, so it
# keeps 25 ps with a larger buffer limit (below), and the input port's 15.3
# ps of 15 ps, so it keeps 20 ps with a larger buffer limit.
# The error block's took 12.8 ps of 10 ps, so it keeps 15 ps, and the status
# network's 12.3 ps, so it keeps 20 ps. The output port's took 11.3 ps of 10
# ps, and at 20 ps its repair ran out of hold buffers, so it keeps 15 ps with
# a larger buffer limit (below).
ELH_GRT_HOLD_MARGIN_elh_col      = 20
ELH_GRT_HOLD_MARGIN_elh_csr      = 25
ELH_GRT_HOLD_MARGIN_elh_err      = 15
ELH_GRT_HOLD_MARGIN_elh_in_port  = 20
ELH_GRT_HOLD_MARGIN_elh_status   = 20
ELH_GRT_HOLD_MARGIN_elh_out_port = 15
export ELH_GRT_HOLD_MARGIN  = $(or $(ELH_GRT_HOLD_MARGIN_$(UNIT)),10)
export PRE_GLOBAL_ROUTE_TCL = $(ELH_SYN_DIR)/grt_hold.tcl
export PRE_CTS_TCL          = $(ELH_SYN_DIR)/buffer_limit.tcl

# Hold buffers a repair may add, in percent of the instances (the tool's
# default is 20). Most flops of the row bus take their data straight from one
# of its 5,786 input pins, across a die sized for the pin ring, and its clock
# tree stage adds about 5,600 hold buffers, more than the default allows.
# The output port's repair, which now holds every output for 100 ps, stopped
# at the 20 % limit after 1,782 buffers, and the input port's repair at a
# 20 ps margin reached that limit in an earlier layout. The register block
# gets the same limit for its 25 ps margin.
ELH_BUFFER_PERCENT_elh_row      = 60
ELH_BUFFER_PERCENT_elh_csr      = 35
ELH_BUFFER_PERCENT_elh_in_port  = 35
ELH_BUFFER_PERCENT_elh_out_port = 35
export ELH_BUFFER_PERCENT       = $(or $(ELH_BUFFER_PERCENT_$(UNIT)),20)
