# Dentex-PP build and test

export DTX_ROOT := $(CURDIR)
BUILD ?= $(CURDIR)/build
export BUILD

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOPS := ingress egress
LINT_FLAGS := --lint-only -Wall $(DTX_ROOT)/rtl/lint/verilator.vlt
UNIT_TESTS := output stage deparser parser exact hash lpm stateful ternary config reorder frontend
MUTANT_CI_UNITS := config deparser exact frontend output reorder stage stateful ternary
JOBS ?= $(shell nproc)
export JOBS

.PHONY: all lint test unit top top-full elab elab-ingress elab-egress model formal mutants mutants-check mutants-ci synth clean
SYN_BLOCKS := frontend entry config stage-exact stage-lpm stage-ternary deparser output \
  parser_table_port parser_engine parser

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) $(LINT_FLAGS) -f rtl/$$top.f --top-module dtx_$${top}_top || exit 1; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q -f rtl/$$top.f --top dtx_$${top}_top || exit 1; \
	done
	@echo "lint: all builds clean"

# Unit and top-level tests
test: unit top

unit:
	@bash scripts/run_units.sh $(UNIT_TESTS)

top:
	@bash dv/scripts/run_top.sh

# Every top-level test, including the longer line-rate sizes and random seeds
top-full:
	@TOP_TESTS="smoke programs line_rate_64 line_rate_65 line_rate_128 line_rate_512 line_rate_1518 \
	  tunnel_rate_64 tunnel_rate_65 tunnel_rate_128 tunnel_rate_512 tunnel_rate_1518 backpressure \
	  input_errors reset_traffic first_cycle slverr commit_traffic commit_deep token_race \
	  insert_stream cpu_slow random_traffic:1 random_traffic:2 random_traffic:3 random_traffic:4 \
	  ingress_tables lpm_routes lpm_short_routes acl_epochs counters_traffic meter_colors \
	  register_program register_same_index lpm_swap_inflight commit_stalled_deep hdr_end_256 \
	  hdr_cross_256 ipv4_ihl_low mpls_five full_rate_65 random_ingress:1 random_ingress:2 \
	  random_ingress:3 random_ingress:4 random_ingress:5 hitless_update deep_then_burst commit_barrier \
	  spare_slots_64 spare_slots_65 key_layout_change hitless_update_full key_layout_change_full \
	  key_layout_over" \
	  bash dv/scripts/run_top.sh

# One-line RTL faults from dv/mutants/mutants.tsv, each run against its unit testbench or proof
mutants:
	@python3 scripts/run_mutants.py --jobs $(JOBS)

# Report the rows whose line has moved or is gone, without building
mutants-check:
	@python3 scripts/run_mutants.py --check-lines

# The rows of the units whose faults are all resolved, which CI runs
mutants-ci:
	@python3 scripts/run_mutants.py --jobs $(JOBS) --units $(MUTANT_CI_UNITS)

# Elaborate every build in Yosys and check the netlist
elab: elab-ingress elab-egress

elab-ingress:
	@bash scripts/elab.sh ingress

elab-egress:
	@bash scripts/elab.sh egress

# SymbiYosys proofs and their simulations
formal:
	@BUILD_DIR=$(BUILD)/formal bash formal/run.sh
	@BUILD_DIR=$(BUILD)/formal bash formal/stateful/run.sh

# Synthesize and time each unit on ASAP7 at 320 MHz, one run at a time, outside CI
synth:
	@for unit in $(SYN_BLOCKS); do $(MAKE) --no-print-directory synth-$$unit || exit 1; done
	@python3 syn/summary.py --collect $(BUILD)/syn --units $(SYN_BLOCKS)

.PHONY: $(addprefix synth-,$(SYN_BLOCKS))
$(addprefix synth-,$(SYN_BLOCKS)): synth-%:
	BUILD_DIR=$(BUILD)/syn bash syn/run.sh $*

# Protocol models, outside CI
model:
	@bash model/run.sh epoch
	@bash model/run.sh exact_move

clean:
	rm -rf $(BUILD)
