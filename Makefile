# Baudette-PCS build and test targets

BUILD ?= build
TOP := bd_port
FLIST := rtl/bd_port.f
INC := -Irtl/include
UNITS := fenc fsyn fkes fcor lane pcs cdc mtx mrx csr llr cbf
LAYOUT_UNITS := fenc fsyn fkes fcor

# Parameters of the reduced lane layout, as syn/config.mk gives them
LANE_LAYOUT_PARAMS := $(shell sed -n 's/^layout_params_lane = //p' syn/config.mk)
LANE_LAYOUT_G := $(strip $(shell echo $(LANE_LAYOUT_PARAMS) | xargs -n 2 printf -- '-G%s=%s '))
JOBS ?= $(shell nproc)

export BUILD

# Cache the C++ compiles of the Verilator builds, so that the mutant copies reuse the unit builds.
# The base folder makes the absolute paths of a copy under build/mutants match those of the tree.
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(abspath .)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros

# Every test simulator is built with line, branch and user coverage, and each run writes its own
# data file under $(COVERAGE_DATA), which make coverage merges and judges. The branch counters
# keep Verilator from splitting some generated combinational chains, which it then reports as
# UNOPTFLAT; that costs only speed, so the warning is off in these builds. The counters also
# make gcc several times slower at -Os and -O2, so the unit builds compile at -O1. A run that
# stops on a failed check still writes its data.
# Each generated file is compiled on its own rather than in output groups, so that a mutant copy
# misses the compile cache only on the few files that its row changes.
COVERAGE_FLAGS := --coverage-line --coverage-user -Wno-UNOPTFLAT $(abspath dv/coverage/coverage.vlt) \
	-CFLAGS -DVL_USER_STOP $(abspath dv/coverage/bd_cov_stop.cpp) --output-groups 0
COVERAGE_DATA := $(abspath $(BUILD))/coverage
cov_wrap = sh dv/coverage/wrap.sh $(1) $(COVERAGE_DATA)/$(2)

# A two-core machine runs everything at JOBS=2, and its targets may wait longer for a core
TOP_JOBS ?= $(JOBS)
CI_TIMEOUT := $(if $(filter 1 2 3,$(JOBS)),7000,3600)

.PHONY: ci lint elab test coverage mutants mutants-draw model synth pnr clean

# Every CI target runs in one scheduler. The two-port testbench build and the top-level tests
# are the critical path and run at normal priority, and everything else fills the idle cores
# at a lower priority, longest first. The time-out is long because a niced target can wait
# for cores while the top-level tests run. Coverage starts when every test has finished.
ci:
	rm -rf $(COVERAGE_DATA)
	python3 scripts/run_tests.py --jobs $(JOBS) --timeout $(CI_TIMEOUT) --critical top-sim --critical test-top \
	  $(addprefix --hold ,$(CI_HOLDS) $(MUTANT_HOLDS) 'coverage=test-*') top-sim $(CI_TOP_TARGETS) \
	  elab $(CI_UNIT_TARGETS) lint $(FORMAL_TARGETS) $(addprefix mutant-,$(MUTANT_ROWS)) coverage

-include $(wildcard dv/*/test.mk formal/*/formal.mk)

# Lint the product build and the 20-symbol and reduced layout builds
lint:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall $(INC) -f $(FLIST) --top-module $(TOP)
	@echo "lint: slang on $(TOP)"
	slang -q $(INC) -f $(FLIST) --top $(TOP)
	@for unit in $(LAYOUT_UNITS); do \
	  echo "lint: verilator -Wall on bd_$$unit at SYMS=20"; \
	  verilator --lint-only -Wall $(INC) -f rtl/$$unit/$$unit.f --top-module bd_$$unit -GSYMS=20 || exit 1; \
	done
	@test -n "$(LANE_LAYOUT_PARAMS)" || { echo "lint: no lane layout parameters in syn/config.mk"; exit 1; }
	@echo "lint: verilator -Wall on bd_lane at $(LANE_LAYOUT_G)"
	verilator --lint-only -Wall $(INC) -f rtl/lane/lane.f --top-module bd_lane $(LANE_LAYOUT_G)
	@echo "lint: slang on bd_lane at $(LANE_LAYOUT_G)"
	slang -q $(INC) -f rtl/lane/lane.f --top bd_lane $(LANE_LAYOUT_G)
	@echo "lint: passed"

# Elaborate in Yosys and refuse latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang $(TOP)"
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p "read_slang $(INC) -f $(FLIST) --top $(TOP); hierarchy -top $(TOP); proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@test -n "$(LANE_LAYOUT_PARAMS)" || { echo "elab: no lane layout parameters in syn/config.mk"; exit 1; }
	@echo "elab: yosys read_slang bd_lane at $(LANE_LAYOUT_G)"
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/lane.log -p "read_slang $(INC) -f rtl/lane/lane.f $(LANE_LAYOUT_G) --top bd_lane; hierarchy -top bd_lane; proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab: passed"

# Unit and top-level tests; known issues are listed in dv/known_issues.txt
test:
	rm -rf $(COVERAGE_DATA)
	python3 scripts/run_tests.py --jobs $(JOBS) --timeout $(CI_TIMEOUT) --critical top-sim --critical test-top \
	  $(addprefix --hold ,$(CI_HOLDS)) top-sim $(CI_TOP_TARGETS) $(CI_UNIT_TARGETS)

# Longest first, from the last CI run. The second target of a unit waits for its first, which
# builds the testbench they share.
CI_UNIT_TARGETS := $(foreach u,fcor mtx llr lane csr fenc fkes fsyn cbf pcs mrx cdc,test-$(u)) \
	$(addprefix test-lane-,$(LANE_CASES)) test-mrx-reset test-mtx-nack_latency test-mtx-nack_rate
CI_HOLDS := 'test-top*=top-sim' $(addsuffix =test-lane,$(addprefix test-lane-,$(LANE_CASES))) \
	test-mrx-reset=test-mrx test-mtx-nack_latency=test-mtx test-mtx-nack_rate=test-mtx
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

# Merge the coverage data of the last make test or make ci and judge it against 90 %
coverage:
	python3 dv/coverage/report.py --data $(COVERAGE_DATA) --out $(COVERAGE_DATA)/report \
	  --exclusions dv/coverage/exclusions.txt --known dv/known_issues.txt --units "$(UNITS)"

model:
	$(MAKE) -C model

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)

# Proofs: lane lock state machine and candidate tracker, crossing pointers, retry order, window and replay, credit
# gate and balance, and retry mutant equivalence. CI runs the mutant equivalence proofs as the
# mutant rows that name them.
FORMAL_TARGETS := formal-lane formal-cdc formal-llr-rx formal-llr-tx formal-cbf

.PHONY: formal formal-lane
formal: $(FORMAL_TARGETS) formal-llr

formal-lane:
	@mkdir -p $(BUILD)/formal/lane
	@echo "proving the lane lock state machine"
	cd formal/lane && sby -f --prefix $(abspath $(BUILD))/formal/lane/lock lock.sby
	@echo "proving the lane marker candidate tracker"
	cd formal/lane && sby -f --prefix $(abspath $(BUILD))/formal/lane/track track.sby
