# Lane unit tests: make -f dv/lane/test.mk test-lane

BUILD ?= build
LANE_BUILD := $(BUILD)/lane
LANE_SEED ?= 1
LANE_VFLAGS = --binary --timing --assert --x-initial unique --x-assign unique $(COVERAGE_FLAGS) \
	-Wno-fatal -Wno-lint -Wno-style -O2 --top-module tb_lane \
	-Irtl/include -CFLAGS -O1 -j 2

.PHONY: test-lane test-lane-reduced lint-lane

$(LANE_BUILD)/Vtb_lane: rtl/lane/*.v rtl/include/bd_lane.vh rtl/include/bd_defs.vh dv/lane/*.sv rtl/lane/lane.f
	@mkdir -p $(LANE_BUILD)
	verilator $(LANE_VFLAGS) --Mdir $(LANE_BUILD) -f rtl/lane/lane.f \
		dv/lane/bd_lane_checker.sv dv/lane/tb_lane.sv -o Vtb_lane > $(LANE_BUILD)/build.log 2>&1 \
		|| (tail -40 $(LANE_BUILD)/build.log; exit 1)
	@$(call cov_wrap,$@,lane)

test-lane: $(LANE_BUILD)/Vtb_lane
	@echo '$(LANE_BUILD)/Vtb_lane +verilator+rand+reset+2 +verilator+seed+$(LANE_SEED) +seed=$(LANE_SEED)'
	@{ $(LANE_BUILD)/Vtb_lane +verilator+rand+reset+2 +verilator+seed+$(LANE_SEED) +seed=$(LANE_SEED); echo $$? > $(LANE_BUILD)/run.status; } 2>&1 | tee $(LANE_BUILD)/run.log; \
	status=$$(cat $(LANE_BUILD)/run.status); \
	if [ $$status -ne 0 ] && ! grep -qE '^[0-9]+ passed, [0-9]+ failed' $(LANE_BUILD)/run.log; then \
	  echo "FAIL test-lane: simulation stopped with status $$status before its summary"; \
	  echo '0 passed, 1 failed'; \
	fi; \
	exit $$status

# The layout build, with the candidate list and delay FIFO of syn/config.mk, on the cases
# whose skew fits it
LANE_REDUCED_BUILD := $(BUILD)/lane-reduced
LANE_REDUCED_PARAMS = $(LANE_LAYOUT_G)

$(LANE_REDUCED_BUILD)/Vtb_lane: rtl/lane/*.v rtl/include/bd_lane.vh rtl/include/bd_defs.vh dv/lane/*.sv rtl/lane/lane.f
	@mkdir -p $(LANE_REDUCED_BUILD)
	verilator $(LANE_VFLAGS) $(LANE_REDUCED_PARAMS) --Mdir $(LANE_REDUCED_BUILD) -f rtl/lane/lane.f \
		dv/lane/bd_lane_checker.sv dv/lane/tb_lane.sv -o Vtb_lane > $(LANE_REDUCED_BUILD)/build.log 2>&1 \
		|| (tail -40 $(LANE_REDUCED_BUILD)/build.log; exit 1)
	@$(call cov_wrap,$@,lane-reduced)

test-lane-reduced: $(LANE_REDUCED_BUILD)/Vtb_lane
	$(LANE_REDUCED_BUILD)/Vtb_lane +verilator+rand+reset+2 +verilator+seed+$(LANE_SEED) +seed=$(LANE_SEED)

# Cases that run alone, each under its own target (make test-lane-lock_marker_flood)
LANE_CASES := lock_n4_skew32_ambiguous lock_n8_skew32_ambiguous relock_fragment_flood lock_marker_flood
.PHONY: $(addprefix test-lane-,$(LANE_CASES))

$(addprefix test-lane-,$(LANE_CASES)): test-lane-%: $(LANE_BUILD)/Vtb_lane
	$(LANE_BUILD)/Vtb_lane +verilator+rand+reset+2 +verilator+seed+$(LANE_SEED) +seed=$(LANE_SEED) +case=$*

lint-lane:
	verilator --lint-only -Wall -Irtl/include -f rtl/lane/lane.f --top-module bd_lane
