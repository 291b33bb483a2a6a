# Khanka-NVMe OpenROAD flow configuration

# Select the top and the build
DESIGN_TOP ?= kh_nvme
KH_BUILD ?= default
KH_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
KH_RTL_DIR ?= $(abspath $(KH_SYN_DIR)/../rtl)

ifeq ($(filter default lean small,$(KH_BUILD)),)
  $(error KH_BUILD must be default, lean or small, not '$(KH_BUILD)')
endif

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN_TOP)
export DESIGN_NICKNAME = $(DESIGN_TOP)_$(KH_BUILD)

# Read the design files from the top-level list
export VERILOG_FILES := $(shell $(KH_SYN_DIR)/flist.sh $(KH_RTL_DIR)/kh_nvme.f)
ifeq ($(strip $(VERILOG_FILES)),)
  $(error no design files found through $(KH_RTL_DIR)/kh_nvme.f)
endif
export SDC_FILE = $(KH_SYN_DIR)/kh_nvme.sdc

# Set the build macros
export VERILOG_DEFINES = -DSYNTHESIS
ifeq ($(KH_BUILD),lean)
  export VERILOG_DEFINES += -DKH_LEAN_BUILD
endif
ifeq ($(KH_BUILD),small)
  export VERILOG_DEFINES += -DKH_SMALL_BUILD
endif

# Synthesize with slang and keep adders out of ABC
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# List the RAM macros that kh_sram_sp and kh_rf_1r1w can pick
KH_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 \
            fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(KH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time at the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Spread the 256-bit data paths of kh_pi
# At 40% utilization and a density of 0.55 its detailed routing had not
# converged after 1 h 48 min. At 25% and 0.45 it routed with no violation.
ifeq ($(DESIGN_TOP),kh_pi)
  export CORE_UTILIZATION ?= 25
  export PLACE_DENSITY ?= 0.45
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Repair hold to a margin before routing
# Hold is repaired at clock tree synthesis on estimated parasitics, and the
# routed wires then took up to 3 ps of it back at both corners, so the repair
# aims 20 ps above zero. In kh_sqarb the routed wires took 22 ps back on the
# flops into its fetch buffer RAM, which left -1.8 ps at BC, so that unit
# aims 40 ps above zero.
ifeq ($(DESIGN_TOP),kh_sqarb)
  export HOLD_SLACK_MARGIN ?= 40
endif
export HOLD_SLACK_MARGIN ?= 20
