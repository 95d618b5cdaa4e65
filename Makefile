include tools/flow.mk

BUILDS      := crrd cmsd crrd_og
TOP         := akm_fabric
BUILD_DIR   := build
MACRO_VIEWS := -F dv/sram/sram_models.f
JOBS        ?= $(shell nproc)

.PHONY: all ci lint test elab model mutants survivors coverage synth pnr tools clean

all: ci

ci: lint elab formal test mutants

tools:
	@for tool in $(REQUIRED_TOOLS) verilator slang python3; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# lint: every shipped build, both linters
lint: tools
	@$(MAKE) --no-print-directory -j$(words $(BUILDS)) $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD_DIR)/lint
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt \
	  -F rtl/builds/akm_$*.f $(MACRO_VIEWS)
	slang --top $(TOP) --error-limit 20 -F rtl/builds/akm_$*.f $(MACRO_VIEWS)

# elab: structural check of every shipped build
elab: tools
	@$(MAKE) --no-print-directory -j$(words $(BUILDS)) $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_CHECK_SCRIPT) $(TOP) rtl/builds/akm_$*.f $(BUILD_DIR)/elab/$*.log $(wildcard dv/sram/fake*.sv)

# test: self-checking unit and top-level regression. A 64-port throughput row
# takes about 5 minutes, and the simulator was seen to restart a run on an
# internal fault, so a row may take up to an hour.
test: tools
	python3 dv/run_tests.py dv/tests.txt --simulate $(SIMULATE) --jobs $(JOBS) \
	  --logs $(BUILD_DIR)/tests --group ci --timeout 3600

test-%: tools
	python3 dv/run_tests.py dv/tests.txt --simulate $(SIMULATE) --jobs $(JOBS) \
	  --logs $(BUILD_DIR)/tests --group $*

clean:
	rm -rf $(BUILD_DIR)

# model: Murphi models of the credit protocol and the VOQ slot pipeline
MODELS := credit_resync voq_pipeline

model: $(addprefix model-,$(MODELS))

model-%:
	@command -v rumur >/dev/null || { echo "missing tool: rumur (apt package rumur)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	rumur dv/murphi/$*.m --output $(BUILD_DIR)/model/$*.c
	cc -O2 -mcx16 -o $(BUILD_DIR)/model/$* $(BUILD_DIR)/model/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/model/$* | tee $(BUILD_DIR)/model/$*.log | tail -4
	grep -q "No error found" $(BUILD_DIR)/model/$*.log

# mutants: planted test bugs of the table, each run on a copy against its test
mutants: tools
	python3 dv/mutants/run_mutants.py --jobs $(JOBS) --work $(BUILD_DIR)/mutants

# survivors: equivalence proofs of the matcher mutants that no unit test catches, outside CI
survivors:
	@command -v sby >/dev/null || { echo "missing tool: sby"; exit 1; }
	python3 dv/unit/dispatch_matcher/check_survivors.py --jobs $(JOBS) --work $(BUILD_DIR)/survivors

# synth: 64-port build of each scheme
include tools/synth.mk

synth: tools $(addprefix synth-,$(BUILDS))
	@$(MAKE) --no-print-directory synth-summary

# pnr: layout of the 16-port build, unit by unit, outside CI
include tools/pnr.mk

# coverage: the cover rows in Verilator with line, branch and cover-point coverage of rtl/
coverage:
	@for tool in verilator verilator_coverage make python3; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	python3 dv/coverage/run_coverage.py dv/tests.txt --group cover --jobs $(JOBS) \
	  --work $(BUILD_DIR)/coverage

# formal: proofs at small sizes, one SymbiYosys run per file in dv/formal
PROOFS := cell_buffer rr_arbiter dispatch_matcher dispatch_matcher_progress credit_return \
          voq_manager voq_order credit_pair central_arbiter

.PHONY: formal

formal:
	@$(MAKE) --no-print-directory -j$(words $(PROOFS)) $(addprefix formal-,$(PROOFS))

formal-%:
	@command -v sby >/dev/null || { echo "missing tool: sby"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	sby -f --prefix $(BUILD_DIR)/formal/$* dv/formal/akm_$*.sby
