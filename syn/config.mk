# shared by make synth (full design) and make pnr (one unit at a time)
IW_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export IW_ROOT

export PLATFORM = ihp-sg13g2
export IW_TOP ?= iw_ofdm_rx
export DESIGN_NAME = $(IW_TOP)
export DESIGN_NICKNAME = $(IW_TOP)

# file list, expanded from the simulation .f files; layouts read a snapshot of rtl/ in IW_SRC, and
# a unit alone reads its own list (the top's without the other units)
IW_SRC ?= $(IW_ROOT)
IW_FILELIST ?= $(IW_SRC)/rtl/iw_ofdm_rx.f
iw_flist = $(shell sed -e 's|$${IW_ROOT}|$(IW_SRC)|g' -e '/^+incdir+/d' $(1))
iw_expand = $(if $(1),$(if $(filter -f,$(firstword $(1))),$(call iw_expand,$(call iw_flist,$(word 2,$(1)))) $(call iw_expand,$(wordlist 3,$(words $(1)),$(1))),$(firstword $(1)) $(call iw_expand,$(wordlist 2,$(words $(1)),$(1)))))

export VERILOG_FILES = $(strip $(call iw_expand,$(call iw_flist,$(IW_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(IW_SRC)/rtl
export VERILOG_DEFINES = -D IW_SRAM_MACROS -D IW_NO_ASSERT
export SDC_FILE = $(IW_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# every carry as a Kogge-Stone prefix; Yosys alone builds Brent-Kung, which left the stage-1
# look-ahead loops 0.5 ns slower
export SYNTH_OPERATIONS_ARGS = -extra-map +/choices/kogge-stone.v
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000

# The constant tables (twiddles, reference sequences) are ROMs that become logic, and the flow's
# memory limit counts them too. The limit is raised for them, and make synth checks every memory
# with a write port against 4,096 bits instead.
export SYNTH_MEMORY_MAX_BITS = 65536

# units and their direct submodules stay modules, for the cells and slack of each in the reports
export IW_UNITS = fe ddc sync fft chest eq csr
export SYNTH_CANONICALIZE_TCL = $(IW_ROOT)/syn/keep.tcl

# sg13g2 SRAM macros, every shape the RAM wrappers can pick
IW_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
IW_SRAM_CELLS = $(basename $(notdir $(wildcard $(IW_SRAM_DIR)/lef/RM_IHPSG13_*.lef)))

export ADDITIONAL_LEFS = $(foreach cell,$(IW_SRAM_CELLS),$(IW_SRAM_DIR)/lef/$(cell).lef)
export ADDITIONAL_GDS = $(foreach cell,$(IW_SRAM_CELLS),$(IW_SRAM_DIR)/gds/$(cell).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach cell,$(IW_SRAM_CELLS),$(IW_SRAM_DIR)/lib/$(cell)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach cell,$(IW_SRAM_CELLS),$(IW_SRAM_DIR)/lib/$(cell)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach cell,$(IW_SRAM_CELLS),$(IW_SRAM_DIR)/lib/$(cell)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_SLOW_LIBS)

# synthesis maps against the slow corner, the one that setup is checked at; the platform's
# default is the typical library, which left paths several nanoseconds short at slow
export LIB_FILES = $(SLOW_LIB_FILES)
export CORNERS = slow fast

# layout; the power ring needs 20 um between core and die
export CORE_MARGIN = 20
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 0.2
export SETUP_SLACK_MARGIN ?= 0.0

# Hold is timed again on the extracted parasitics of the detailed route and repaired where it
# fails (route_hold.tcl). The flow clears its own margins before that step, so they are passed on
# under other names.
export POST_DETAIL_ROUTE_TCL = $(IW_ROOT)/syn/route_hold.tcl
export IW_HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN)
export IW_SETUP_SLACK_MARGIN = $(SETUP_SLACK_MARGIN)

# Facing pin edges of two macros share the channel between their halos. With 20 um each, the
# eight symbol buffers of iw_fft left a channel too narrow for their data pins.
export MACRO_PLACE_HALO ?= 40 40
export PDN_TCL = $(IW_ROOT)/syn/pdn.tcl
export TNS_END_PERCENT ?= 100
