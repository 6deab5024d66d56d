# =============================================================================
# Makefile : lint, test, elaboration and model runs of Baringo-CP
# =============================================================================

include tools/tools.mk

TOP        := brg_top
TOP_LIST   := rtl/brg_top.f
SIM_LIST   := rtl/brg_sim.f
TEST_LISTS := $(sort $(wildcard dv/*/tests.list))
LONG_LISTS := $(sort $(wildcard dv/*/long.list))
ACCURACY_VECTORS := build/tests/top_main_one_import.vec build/tests/top_rated_load.vec \
                    build/tests/top_doi_rated_load.vec build/tests/top_walk_accuracy.vec

.PHONY: all lint test test-long elab model synth gls pnr mutants coverage formal check-tools clean

all: lint test elab

check-tools:
	@for t in $(TOOLS_NEEDED) verilator verilator_coverage slang python3 yosys sby eqy; do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done

lint: check-tools
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt syn/brg_cells.sv -f $(TOP_LIST)
	slang --top $(TOP) syn/brg_cells.sv -f $(TOP_LIST)
	slang --top $(TOP) -f $(SIM_LIST)
	dv/mutants/run.sh --rows

test: check-tools
	$(SIM_RUN) $(TEST_LISTS)
	python3 dv/numpy/brg_accuracy.py $(ACCURACY_VECTORS)

test-long: check-tools
	$(SIM_RUN) $(LONG_LISTS)

elab: check-tools
	$(ELAB_CMD)

model:
	bash model/run.sh

synth: check-tools
	$(SYNTH_CMD)

gls: check-tools
	$(GLS_CMD)

# unit layouts, then the gate-level run
# The recursive make stands on its own line, because make -n runs every line
# that names it and would otherwise start the layouts.
pnr: check-tools
	$(PNR_CMD)
	$(MAKE) gls

mutants: check-tools
	dv/mutants/run.sh

coverage: check-tools
	dv/coverage/run.sh $(TEST_LISTS)

formal:
	bash formal/run.sh

clean:
	rm -rf build
