# Baudette-PCS build and test targets

BUILD ?= build
TOP := bd_port
FLIST := rtl/bd_port.f
INC := -Irtl/include
UNITS := fenc fsyn fkes fcor lane pcs cdc mtx mrx csr llr cbf
LAYOUT_UNITS := fenc fsyn fcor
JOBS ?= $(shell nproc)

export BUILD

# Cache the C++ compiles of the Verilator builds, so that the mutant copies reuse the unit builds
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros

.PHONY: ci lint elab test mutants mutants-draw model synth pnr clean

# Every CI target runs in one scheduler. The two-port testbench build and the top-level tests
# are the critical path and run at normal priority, and everything else fills the idle cores
# at a lower priority, longest first. The time-out is long because a niced target can wait
# for cores while the top-level tests run.
ci:
	python3 scripts/run_tests.py --jobs $(JOBS) --timeout 3600 --critical top-sim --critical test-top \
	  $(addprefix --hold ,$(CI_HOLDS) $(MUTANT_HOLDS)) top-sim $(CI_TOP_TARGETS) \
	  elab $(CI_UNIT_TARGETS) lint $(FORMAL_TARGETS) $(addprefix mutant-,$(MUTANT_ROWS))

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
	python3 scripts/run_tests.py --jobs $(JOBS) --critical top-sim --critical test-top \
	  $(addprefix --hold ,$(CI_HOLDS)) top-sim $(CI_TOP_TARGETS) $(CI_UNIT_TARGETS)

# Longest first, from the last CI run. The second target of a unit waits for its first, which
# builds the testbench they share.
CI_UNIT_TARGETS := $(foreach u,fcor mtx llr lane csr fenc fkes fsyn cbf pcs mrx cdc,test-$(u)) \
	test-lane-known test-mrx-reset
CI_HOLDS := 'test-top*=top-sim' test-lane-known=test-lane test-mrx-reset=test-mrx
CI_TOP_FIRST := test-top-retry_uncorr test-top-retry_stamps test-top-bypass_switch \
	test-top-credit_rate_mixed test-top-credit_rate_jumbo test-top
CI_TOP_TARGETS = $(foreach t,$(CI_TOP_FIRST),$(filter $(t),$(TOP_CI_TARGETS))) \
	$(filter-out $(CI_TOP_FIRST),$(TOP_CI_TARGETS))

# Mutant rows that have joined, each a target of its own that starts once its unit test has
# built, so that the copy finds the unit's C++ in the compile cache
MUTANT_ROWS := $(shell python3 scripts/mutants.py list)
MUTANT_HOLDS := $(shell python3 scripts/mutants.py list --holds)

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

mutant-%:
	@python3 scripts/mutants.py run --ids $*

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

# Proofs: lane lock state machine, crossing pointers, retry order, window and replay, credit
# gate and balance, and retry mutant equivalence. CI runs the mutant equivalence proofs as the
# mutant rows that name them.
FORMAL_TARGETS := formal-lane formal-cdc formal-llr-rx formal-llr-tx formal-cbf

.PHONY: formal formal-lane
formal: $(FORMAL_TARGETS) formal-llr

formal-lane:
	@mkdir -p $(BUILD)/formal/lane
	@echo "proving the lane lock state machine"
	cd formal/lane && sby -f --prefix $(abspath $(BUILD))/formal/lane/lock lock.sby
