# OpenROAD flow configuration for Petropolis-BDM on ASAP7
# DESIGN_NAME and VERILOG_FILES come from scripts/synth.sh.

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D PBD_ASAP7_MACROS
export SDC_FILE = $(PBD_ROOT)/syn/asap7/constraint.sdc

# Hierarchy kept, adders mapped by the flow without abc
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Flatten modules under 40,000 NAND2 equivalents, because abc maps each kept module alone
export SYNTH_MINIMUM_KEEP_SIZE ?= 40000
export ADDER_MAP_FILE :=

# Raise the flow's array limit to cover the constant tables (LDPC schedule, Es/N0 and sine
# tables, up to 256x64) and register banks at most eight entries deep. Every RAM deeper than
# that goes through a pbd_ram_* wrapper to a macro, so no RAM is built of flops.
export SYNTH_MEMORY_MAX_BITS = 16384

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros used by the RAM wrappers
MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
         fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
         fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Repair hold to 20 ps above zero. The flow repairs timing last on global routing parasitics, and
# detailed routing then took up to 5 ps from about 30 input paths of pbd_debug at BC.
export HOLD_SLACK_MARGIN ?= 20
