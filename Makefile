# Slamet-DDRC build and test targets

include tools/tools.mk

TOP        := sl_ddrc
RTL_LIST   := rtl/sl_ddrc.f
BUILD      := build
UNIT_LISTS := $(sort $(wildcard dv/unit/*/tests.list))
TOP_LIST   := $(wildcard dv/tests/top.list)
PYTHON     ?= python3

.PHONY: all lint lint-verilator lint-slang lint-format elab test test-unit test-top \
        test-regs test-ecc-vectors test-sim model mutants-prove syn pnr pnr-table mutants formal ci clean \
        eqcheck test-netlist pnr-top pnr-top-table

all: lint elab test

# Lint: Verilator -Wall and slang on the shipped build, Verible formatting
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall -Irtl rtl/lint.vlt -f $(RTL_LIST) --top-module $(TOP)

lint-slang:
	mkdir -p $(BUILD)
	slang -Irtl -f $(RTL_LIST) --top $(TOP) -Wextra --error-limit 0 > $(BUILD)/slang.log 2>&1; \
	  status=$$?; cat $(BUILD)/slang.log; \
	  test $$status -eq 0 && grep -q "Build succeeded: 0 errors, 0 warnings" $(BUILD)/slang.log

lint-format:
	@command -v verible-verilog-format > /dev/null || \
	  { echo "lint-format: verible-verilog-format not found on PATH, nothing checked"; exit 1; }
	status=0; \
	for file in rtl/*.v rtl/sl_defs.vh dv/checkers/*.sv dv/unit/*/*.sv dv/unit/*/*.svh \
	    dv/formal/*/*.sv dv/formal/*/*.svh dv/coverage/*.sv dv/tb/*.sv dv/tb/*.svh; do \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	$(ELAB) --top $(TOP) -Irtl -f $(RTL_LIST)

# Tests
test: test-regs test-ecc-vectors test-sim

test-sim:
	SIM="$(SIM)" bash dv/run_tests.sh $(UNIT_LISTS) $(TOP_LIST)

test-unit:
	SIM="$(SIM)" bash dv/run_tests.sh $(UNIT_LISTS)

test-top:
	SIM="$(SIM)" bash dv/run_tests.sh $(TOP_LIST)

# Soak test on the first SOAK_SEEDS seeds of its own list, outside CI
SOAK_LIST  := dv/tests/soak.list
SOAK_SEEDS ?= 20
SOAK_TIMEOUT ?= 3600

.PHONY: soak
soak:
	mkdir -p $(BUILD)/soak
	grep -v '^#' $(SOAK_LIST) | awk 'NF' | head -n $(SOAK_SEEDS) > $(BUILD)/soak/seeds.list
	SIM="$(SIM)" TEST_OUT=$(BUILD)/soak TEST_TIMEOUT=$(SOAK_TIMEOUT) bash dv/run_tests.sh $(BUILD)/soak/seeds.list

# Selected top-level tests under Verilator, after its build (VL_LIST picks the list)
VL_LIST ?= dv/tests/top_verilator.list

.PHONY: test-top-verilator coverage
test-top-verilator:
	VERILATOR_OUT=$(BUILD)/verilator bash dv/verilator/build.sh
	VERILATOR_OUT=$(BUILD)/verilator SIM="bash dv/verilator/run.sh" \
	  TEST_OUT=$(BUILD)/verilator/test bash dv/run_tests.sh $(VL_LIST)

# Line, branch and functional coverage of the RTL over COV_LIST on one Verilator build, with
# the unit benches of COV_UNITS on builds of their own
COV_LIST  ?= dv/tests/top.list
COV_UNITS ?= amap bank csr ecc init phy port qos ras ref repair rh sched xbar

coverage:
	COVERAGE_OUT=$(BUILD)/coverage COVERAGE_UNITS="$(COV_UNITS)" bash dv/coverage/run.sh $(COV_LIST)

# One planted fault per ECC checker assertion, each on a copy of the tree, outside CI
.PHONY: ecc-checker-faults
ecc-checker-faults:
	SIM="$(SIM)" FAULT_OUT=$(BUILD)/ecc_faults bash dv/unit/ecc/checker_faults.sh

test-%:
	SIM="$(SIM)" bash dv/run_tests.sh dv/unit/$*/tests.list

test-regs:
	$(PYTHON) dv/regs/check_regs.py rtl/sl_defs.vh sw/sl_ddrc_regs.h

# The committed ECC vectors must be exactly what the generator gives
test-ecc-vectors:
	mkdir -p $(BUILD)/ecc
	$(PYTHON) dv/ecc/gen_vectors.py --out $(BUILD)/ecc/ecc_vectors.txt
	tail -n +2 $(BUILD)/ecc/ecc_vectors.txt > $(BUILD)/ecc/generated.body
	tail -n +2 dv/tests/cases/ecc_vectors.txt > $(BUILD)/ecc/committed.body
	cmp $(BUILD)/ecc/generated.body $(BUILD)/ecc/committed.body

# Ordering models, outside CI
model:
	bash model/run.sh

# Synthesis at the slow corner
syn:
	bash tools/syn.sh $(BUILD)/syn

# Layout unit by unit at WC and BC (UNIT=sl_qos for one), each with its abstract and
# timing models for the block layout of the top, then the table of figures
PNR_UNITS := sl_init sl_amap sl_rtn_xbar sl_csr sl_phy sl_ecc sl_ref sl_ras sl_qos \
             sl_rh sl_bank sl_port sl_repair sl_sched
UNIT      ?=

PNR_SELECT = $(if $(UNIT),$(UNIT),$(PNR_UNITS))

pnr:
	@status=0; start=$$(date +%s); \
	for unit in $(PNR_SELECT); do \
	  bash tools/pnr.sh $$unit $(BUILD)/pnr/$$unit || status=1; \
	done; \
	$(MAKE) -s pnr-table || status=1; \
	echo "make pnr took $$(($$(date +%s) - start)) s"; exit $$status

# The table alone, from the layouts already in build/pnr
pnr-table:
	@status=0; header=--header; \
	echo "layout figures (ps, um2, mW, s)"; \
	for unit in $(PNR_SELECT); do \
	  $(PYTHON) syn/pnr_report.py $(BUILD)/pnr/$$unit $$unit $$header || status=1; header=; \
	done; exit $$status

# Layout of the top with the units as blocks, from the unit layouts of make pnr
# (UNIT_ABSTRACTS), then its figures
pnr-top:
	@status=0; bash tools/pnr_top.sh $(BUILD)/pnr_top || status=1; \
	$(MAKE) -s pnr-top-table || status=1; exit $$status

pnr-top-table:
	$(PYTHON) syn/top/report.py $(BUILD)/pnr_top

# Equivalence of every unit's routed netlist (make pnr first) with its RTL, and
# of the top's own logic with the units as black boxes, outside CI (one line
# per unit; EQ_UNITS="sl_ref wiring" for some)
EQ_UNITS ?=

eqcheck:
	EQ_ROUTED=$(BUILD)/pnr bash tools/eqcheck.sh $(BUILD)/eq $(EQ_UNITS)

# Boot, sequential and random traffic and a mid-traffic reset on the netlist of
# make syn, from unknown state, outside CI; fails when the netlist is missing
test-netlist:
	SIM="$(SIM_NETLIST)" bash tools/netlist_sim.sh $(BUILD)/syn/$(TOP).syn.v

# Mutants of the units whose tests pass
mutants:
	SIM="$(SIM)" bash dv/mutants/run.sh

# Equivalence proofs of the surviving mutants listed as equivalent, outside CI
mutants-prove:
	bash dv/mutants/prove.sh

# Proofs of dv/formal, which CI runs as well
formal:
	bash dv/formal/run.sh

# Everything CI runs, ending with the pass/fail count
ci:
	bash dv/ci.sh

clean:
	rm -rf $(BUILD)
