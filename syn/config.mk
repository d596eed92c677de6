# Dentex-PP synthesis and layout on ASAP7, shared by every block

export PLATFORM        = asap7
export DESIGN_NAME     ?= dtx_ingress_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export DTX_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

# Sources come from the block's file list, flattened by syn/run.sh
export VERILOG_FILES        ?= $(DTX_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS ?= $(DTX_ROOT)/rtl/include
export VERILOG_DEFINES      ?= -D DTX_ASAP7_MACROS
export VERILOG_TOP_PARAMS   ?=
export SDC_FILE             ?= $(DTX_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Keep the module hierarchy so that the statistics split cells by submodule
export SYNTH_HIERARCHICAL = 1

# Yosys also counts register arrays (slot delay lines, TCAM storage, FIFOs) as
# memories, so the limit is raised above the largest of them. Every RAM goes
# through a wrapper that keeps only arrays of 4,096 bits or less in flip-flops.
export SYNTH_MEMORY_MAX_BITS ?= 196608

# Macros that the RAM wrappers can pick
DTX_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_128x64 \
             fakeram_256x128 fakeram_256x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(DTX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DTX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
