# One parser engine with its state table, synthesis and timing at 320 MHz

export PLATFORM         = asap7
export DESIGN_NAME      = dtx_parser
export DESIGN_NICKNAME  = parser_engine

export DTX_ROOT        ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

# The RAM wrapper must map the 256 x 315 action RAM onto fakeram7_256x256 macros
export PARSER_RAM_FILE ?= $(DTX_ROOT)/rtl/prim/dtx_ram_1p.sv

export VERILOG_FILES = $(DTX_ROOT)/rtl/pkg/dtx_pkg.sv \
                       $(DTX_ROOT)/rtl/prim/dtx_tcam.sv \
                       $(PARSER_RAM_FILE) \
                       $(DTX_ROOT)/rtl/parser/dtx_parser_pkg.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_rr_arbiter.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_window.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_context.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_transition.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_action_table.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_state_table.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_extract.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_engine.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_alloc.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parse_complete.sv \
                       $(DTX_ROOT)/rtl/parser/dtx_parser.sv
export VERILOG_INCLUDE_DIRS = $(DTX_ROOT)/rtl/include
export VERILOG_TOP_PARAMS   = ENGINES 1
export SDC_FILE             = $(DTX_ROOT)/syn/parser_engine/constraint.sdc

# The TCAM stores its 256 x 72 value and care arrays in flip-flops, every entry is compared each cycle
export SYNTH_MEMORY_MAX_BITS = 18432

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
