# Baudette-PCS build and test targets

BUILD ?= build
TOP := bd_port
FLIST := rtl/bd_port.f
INC := -Irtl/include
UNITS := fenc fsyn fkes fcor lane pcs cdc mtx mrx csr llr cbf
LAYOUT_UNITS := fenc fsyn fcor
JOBS ?= $(shell nproc)

export BUILD

.PHONY: ci lint elab test mutants mutants-draw model synth pnr clean

# Elaboration and the proofs are single-threaded, so they run beside the tests
ci:
	$(MAKE) lint
	$(MAKE) -O -j3 elab formal test
	$(MAKE) mutants

-include $(wildcard dv/*/test.mk formal/*/formal.mk)

# Lint the product build and the 20-symbol layout builds
lint:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall $(INC) -f $(FLIST) --top-module $(TOP)
	@echo "lint: slang on $(TOP)"
	slang -q $(INC) -f $(FLIST) --top $(TOP)
	@for unit in $(LAYOUT_UNITS); do \
	  echo "lint: verilator -Wall on bd_$$unit at SYMS=20"; \
	  verilator --lint-only -Wall $(INC) -f rtl/$$unit/$$unit.f --top-module bd_$$unit -GSYMS=20 || exit 1; \
	done
	@echo "lint: passed"

# Elaborate in Yosys and refuse latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang $(TOP)"
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang $(INC) -f $(FLIST) --top $(TOP); hierarchy -top $(TOP); proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab: passed"

# Unit and top-level tests; known issues are listed in dv/known_issues.txt
test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(foreach u,$(UNITS),test-$(u)) test-lane-known test-mrx-reset $(TOP_CI_TARGETS)

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

# Draw the first 30 rows, or a share for units that join later (MUTANT_UNITS="llr cbf")
MUTANT_SHARE ?= 4
mutants-draw:
	python3 scripts/mutants.py draw $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS) --per-unit $(MUTANT_SHARE))

model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)

# Proofs: lane lock state machine and crossing pointers
.PHONY: formal formal-lane
formal: formal-lane formal-cdc

formal-lane:
	@mkdir -p $(BUILD)/formal/lane
	@echo "proving the lane lock state machine"
	cd formal/lane && sby -f --prefix $(abspath $(BUILD))/formal/lane/lock lock.sby
