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

# Flatten modules below 40,000 NAND2 equivalents into their parents, because abc maps every
# kept module in a call of its own and the 351 modules of the whole design took hours
export SYNTH_MINIMUM_KEEP_SIZE = 40000

# Map with the flow's area script. Its speed script spent more than 20 minutes of abc on a
# single large module, and the whole design holds dozens of them.
export ABC_AREA = 1

# Keep every unit of the top level whatever its size, so that the report gives cells per unit
UNIT_INSTANCES = ingest pool timeplan detect coarse symdp track demap raterec decsched output \
                 csr debug
ifeq ($(DESIGN_NAME),pbd_top)
export SYNTH_KEEP_MODULES = $(foreach unit,$(UNIT_INSTANCES),pbd_$(unit)$$pbd_top.u_$(unit)) \
  pbd_ldpc$$pbd_top.g_engine[0].u_ldpc pbd_ldpc$$pbd_top.g_engine[1].u_ldpc
endif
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
