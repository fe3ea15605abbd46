# Gate-level simulation of the synthesized netlists

FLOW_HOME ?= /opt/orfs/flow
GATE_NET ?= $(BUILD)/syn/full
GATE_OUT := $(BUILD)/gate
GATE_JOBS ?= 2
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_PLATFORM_MODELS = $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELLS)/empty.v
GATE_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_*.lib*)
GATE_LIGHT := $(GATE_OUT)/light

# Cell models for Icarus: light (primitives from the liberty functions, put in place of the cell
# instances) or platform (the flow's own cell modules)
GATE_MODELS ?= light
GATE_CELL_MODELS = $(if $(filter platform,$(GATE_MODELS)),$(GATE_PLATFORM_MODELS),$(GATE_LIGHT)/primitives.v)
gate_source = $(if $(filter platform,$(GATE_MODELS)),$(call gate_netlist,$(1)),$(GATE_LIGHT)/$(1).v)
GATE_RESET_DIR = $(GATE_OUT)/reset-$(GATE_MODELS)-$*
GATE_MEMORY ?= 16000000

# Netlists in place of the RTL: port is the glue, and the default is the whole port
GATE_UNITS ?= port $(UNITS)
gate_module = $(if $(filter port,$(1)),bd_port,bd_$(1))
gate_netlist = $(or $(GATE_NET_$(1)),$(GATE_NET))/$(1)/results/asap7/$(call gate_module,$(1))/base/1_2_yosys.v

# Parameters that the port gives its units, which a unit netlist has built in
GATE_PARAMS_fenc := SYMS
GATE_PARAMS_fsyn := SYMS
GATE_PARAMS_fcor := SYMS
GATE_PARAMS_cdc := STAT_W CNT_N CNT_EV_W CFG_W CFG_RESET
gate_keep_params = $(foreach unit,$(UNITS),bd_$(unit)=$(call gate_list,$(GATE_PARAMS_$(unit))))

# Outputs that must be known after reset
GATE_CONTROL_port := tx_ready tx_credit_ok rx_valid rx_sop rx_eop rx_status rx_ts_valid txts_valid pready pslverr irq
GATE_CONTROL_fkes := bd_fkes_valid bd_fkes_fail
GATE_CONTROL_llr := bd_llr_tx_ready bd_llr_tx_valid bd_llr_tx_sop bd_llr_tx_eop bd_llr_tx_err bd_llr_replay \
  bd_llr_abort rx_valid rx_sop rx_eop rx_status rx_ts_valid bd_llr_msg_valid bd_llr_msg_urgent bd_llr_msg_nack \
  bd_llr_cr_sent bd_llr_tx_session_up bd_llr_tx_init_done bd_llr_rx_init bd_llr_rx_reset_mark bd_llr_link_drop \
  bd_llr_ev_nack_sent bd_llr_ev_nack_taken bd_llr_ev_replay bd_llr_ev_timeout bd_llr_ev_dup bd_llr_ev_future \
  bd_llr_ev_init bd_llr_ev_link_drop bd_llr_alarm_timeout
GATE_CONTROL_mtx := tx_ready bd_mtx_slot_owed bd_mtx_beat_valid bd_mtx_beat_ctrl bd_mtx_beat_mark txts_valid \
  bd_mtx_ev_frames bd_mtx_ev_bytes bd_mtx_ev_bins bd_mtx_ev_err bd_mtx_ev_oversize bd_mtx_ev_drop bd_mtx_ev_abort \
  bd_mtx_ev_debt_paid bd_mtx_ev_filler bd_mtx_ev_ts_lost
GATE_CONTROL_lane := bd_lane_req bd_lane_req_reseed bd_lane_mk_debt bd_lane_tx_beat_valid bd_lane_tx_beat_marker \
  bd_lane_tx_beat_mark bd_lane_ev_inj_sym bd_lane_rx_valid bd_lane_rx_cw_start bd_lane_rx_cw_off bd_lane_rx_cw_marker \
  bd_lane_rx_stamp_shift bd_lane_rx_lock bd_lane_rx_align bd_lane_rx_skew_err bd_lane_ev_bad_mk bd_lane_ev_bip_err \
  bd_lane_ev_prbs_err bd_lane_prbs_lock
GATE_CONTROL_cbf := tx_ready tx_credit_ok bd_cbf_tx_valid bd_cbf_tx_sop bd_cbf_tx_eop bd_cbf_tx_err bd_cbf_cr_due \
  bd_cbf_cr_urgent bd_cbf_hold_init_ack bd_cbf_ev_drop bd_cbf_ev_overflow bd_cbf_alarm_overflow
GATE_CONTROL_csr := pready pslverr irq cfg_bypass cfg_fault_en cfg_prbs_tx_en cfg_prbs_rx_en cfg_retry_en \
  cfg_credit_en cfg_mk_period_log2 cfg_lock_good cfg_lock_bad cfg_inj_en cfg_inj_mode
GATE_CONTROL_cdc := bd_cdc_cfg_rx bd_cdc_valid bd_cdc_first bd_cdc_byp bd_cdc_verdict_valid bd_cdc_verdict_bad \
  bd_cdc_nack_valid bd_cdc_uncorr bd_cdc_status bd_cdc_local_fault bd_cdc_remote_fault bd_cdc_link_up \
  bd_cdc_rxcnt_fresh bd_cdc_ovf bd_cdc_unf bd_cdc_msg_ovf bd_cdc_ev_delete bd_cdc_ev_insert
GATE_CONTROL_pcs := bd_pcs_req bd_pcs_slot_req bd_pcs_slot_notice bd_pcs_ev_cut bd_pcs_msg_ready bd_pcs_msg_wait bd_pcs_tx_beat_mark \
  bd_pcs_ev_msg_sent bd_pcs_rx_valid bd_pcs_rx_first bd_pcs_rx_byp bd_pcs_rx_idle bd_pcs_rx_local_fault bd_pcs_rx_remote_fault \
  bd_pcs_snoop_valid bd_pcs_ev_bad_block bd_pcs_ev_msg_drop
GATE_CONTROL_fenc := bd_fenc_req bd_fenc_req_first bd_fenc_cw_start bd_fenc_cw_marker bd_fenc_ts_fire
GATE_CONTROL_fsyn := bd_fsyn_syn_valid bd_fsyn_syn_marker bd_fsyn_raw_valid bd_fsyn_raw_cw_start \
  bd_fsyn_raw_cw_marker bd_fsyn_dly_valid bd_fsyn_dly_cw_start bd_fsyn_dly_cw_marker
GATE_CONTROL_fcor := bd_fcor_beat_valid bd_fcor_beat_poison bd_fcor_beat_first bd_fcor_beat_reseed \
  bd_fcor_beat_byp bd_fcor_mk_valid bd_fcor_uncorr bd_fcor_byp_valid bd_fcor_byp_bad bd_fcor_ev_corr_cw \
  bd_fcor_ev_uncorr_cw bd_fcor_ev_corr_sym bd_fcor_ev_lane_sym bd_fcor_deg_alarm
GATE_CONTROL_mrx := rx_valid rx_sop rx_eop rx_status rx_ts_valid bd_mrx_msg_valid bd_mrx_ev_frames \
  bd_mrx_ev_bytes bd_mrx_ev_bins bd_mrx_ev_fcs bd_mrx_ev_length bd_mrx_ev_poison bd_mrx_ev_retry \
  bd_mrx_ev_error bd_mrx_ev_undersize bd_mrx_ev_oversize bd_mrx_ev_msg_drop bd_mrx_ev_empty_frame \
  bd_mrx_ev_verdict_bad bd_mrx_ev_overflow
gate_empty :=
gate_comma := ,
gate_list = $(subst $(gate_empty) $(gate_empty),$(gate_comma),$(strip $(1)))
GATE_RESET_CYCLES ?= 400

# Random input cycles after the reset check, which gate-compare runs with each set of cell models
GATE_STIMULUS ?= 0
GATE_COMPARE_CYCLES ?= 2000

# Top-level test on the netlist, at a short marker period
GATE_TEST ?= throughput_64@period=4,window=2000

.PHONY: gate-check gate-reset gate-test gate-sim

# Light primitives, and each netlist with its cells replaced by them
$(GATE_LIGHT)/primitives.v: dv/gate/light_cells.py
	@test -n "$(GATE_LIBERTY)" || { echo "gate: no ASAP7 liberty files under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(dir $@)
	python3 dv/gate/light_cells.py --primitives $@ $(GATE_LIBERTY)

$(foreach unit,port $(UNITS),$(eval $(GATE_LIGHT)/$(unit).v: $(call gate_netlist,$(unit)) dv/gate/light_cells.py))
$(GATE_LIGHT)/%.v:
	@mkdir -p $(dir $@)
	python3 dv/gate/light_cells.py --netlist $(call gate_netlist,$*) --out $@.tmp $(GATE_LIBERTY)
	mv $@.tmp $@

# Refuse to start without every netlist
gate-check:
	@missing=0; for pair in $(foreach unit,$(GATE_UNITS),$(unit):$(call gate_netlist,$(unit))); do \
	  unit=$${pair%%:*}; file=$${pair#*:}; \
	  if [ -s $$file ]; then echo "gate: $$unit netlist $$file"; \
	  else echo "gate: $$unit netlist missing, expected $$file"; missing=1; fi; \
	done; exit $$missing

# Reset from X in Icarus with the GATE_MODELS cells, of the port or of one unit (gate-reset-fkes). In the
# port, a unit that GATE_UNITS leaves out runs as RTL, and without port in the list the glue does too.
gate-reset: gate-reset-port

# Yosys gives the port list of the RTL port with numeric widths
gate_rtl_port = $(and $(filter port,$(1)),$(if $(filter port,$(GATE_UNITS)),,rtl))

# In the port, the glue passes each unit only the parameters that its RTL declares, and a unit netlist
# declares them as well and ignores them
gate_port_netlist = $(if $(filter port,$(1)),$(GATE_OUT)/reset-$(GATE_MODELS)-port/glue.v,$(if $(GATE_PARAMS_$(1)),$(GATE_OUT)/reset-$(GATE_MODELS)-port/$(1).v,$(call gate_source,$(1))))
gate_port_params = $(if $(filter port,$(1)),--keep --names $(gate_keep_params),$(if $(GATE_PARAMS_$(1)),--top bd_$(1) --names $(GATE_PARAMS_$(1))))

gate-reset-%:
	@test -n "$(strip $(GATE_CONTROL_$*))" || { echo "gate: no control outputs listed for $*"; exit 1; }
	@$(MAKE) --no-print-directory gate-check GATE_UNITS="$(if $(filter port,$*),$(GATE_UNITS),$*)"
	$(if $(filter platform,$(GATE_MODELS)),,@$(MAKE) --no-print-directory $(GATE_LIGHT)/primitives.v \
	  $(foreach unit,$(if $(filter port,$*),$(GATE_UNITS),$*),$(GATE_LIGHT)/$(unit).v))
	@mkdir -p $(GATE_RESET_DIR)
	$(if $(call gate_rtl_port,$*),TMPDIR=/tmp yosys -q -p "read_verilog $(INC) rtl/bd_port.v; hierarchy -top bd_port; \
	  blackbox bd_port; write_verilog -blackboxes $(GATE_RESET_DIR)/ports.v")
	python3 dv/gate/reset_tb.py --top $(call gate_module,$*) \
	  --netlist $(if $(call gate_rtl_port,$*),$(GATE_RESET_DIR)/ports.v,$(call gate_netlist,$*)) \
	  --control $(call gate_list,$(GATE_CONTROL_$*)) --cycles $(GATE_RESET_CYCLES) --stimulus $(GATE_STIMULUS) \
	  --out $(GATE_RESET_DIR)/tb.v
	$(if $(filter port,$*),$(foreach unit,$(GATE_UNITS),$(if $(call gate_port_params,$(unit)),\
	  python3 dv/gate/params.py --netlist $(call gate_source,$(unit)) --out $(call gate_port_netlist,$(unit)) \
	  $(call gate_port_params,$(unit)) &&)) true)
	@echo "gate: compiling $* in Icarus"
	@# Icarus skips the timing checks of the flip-flop models with a warning for each, which is dropped here
	ulimit -v $(GATE_MEMORY) && iverilog -g2005 -o $(GATE_RESET_DIR)/sim -s bd_gate_reset_tb $(GATE_RESET_DIR)/tb.v \
	  $(if $(filter port,$*),$(foreach unit,$(GATE_UNITS),$(call gate_port_netlist,$(unit))) $(INC) $(GATE_RTL),\
	    $(call gate_source,$*)) \
	  dv/gate/bd_gate_macros.v $(GATE_CELL_MODELS) > $(GATE_RESET_DIR)/compile.log 2>&1; \
	  status=$$?; grep -v 'sorry: ifnone with an edge-sensitive path' $(GATE_RESET_DIR)/compile.log; exit $$status
	@echo "gate: running $* from X"
	cd $(GATE_RESET_DIR) && ulimit -v $(GATE_MEMORY) && stdbuf -oL vvp -n sim

# Reset check and random run of one unit with both sets of cell models, whose output traces must agree
# from the first reset cycle on
gate-compare-%:
	$(MAKE) --no-print-directory gate-reset-$* GATE_MODELS=platform GATE_STIMULUS=$(GATE_COMPARE_CYCLES)
	$(MAKE) --no-print-directory gate-reset-$* GATE_MODELS=light GATE_STIMULUS=$(GATE_COMPARE_CYCLES)
	@for models in platform light; do \
	  lines=$$(wc -l < $(GATE_OUT)/reset-$$models-$*/trace.txt); \
	  unknown=$$(grep -c x $(GATE_OUT)/reset-$$models-$*/trace.txt); \
	  echo "gate: $$models models traced $$lines cycles, $$unknown of them with an unknown output bit"; \
	  test $$lines -gt $(GATE_COMPARE_CYCLES) || { echo "gate: $$models trace is short"; exit 1; }; \
	done
	cmp $(GATE_OUT)/reset-platform-$*/trace.txt $(GATE_OUT)/reset-light-$*/trace.txt
	@echo "gate: $* outputs agree in every cycle from reset to the end of $(GATE_COMPARE_CYCLES) random cycles"

# Two-state copy of a netlist for Verilator, which takes no UDP: an assignment for each gate and an always
# block for each flip-flop, from the same liberty functions
$(foreach unit,port $(UNITS),$(eval $(GATE_OUT)/plain/$(unit).v: $(call gate_netlist,$(unit)) dv/gate/light_cells.py))
$(GATE_OUT)/plain/%.v:
	@mkdir -p $(GATE_OUT)/plain
	$(if $(filter port,$*),python3 dv/gate/params.py --netlist $(call gate_netlist,$*) --out $@.in $(call gate_port_params,$*))
	@echo "gate: writing the cells of $* as assignments"
	python3 dv/gate/light_cells.py --plain --netlist $(if $(filter port,$*),$@.in,$(call gate_netlist,$*)) \
	  --out $@.tmp $(GATE_LIBERTY)
	rm -f $@.in
	mv $@.tmp $@

# The testbench binds its observer to ports of bd_fcor only, and leaves out the cover modules, which read RTL names
GATE_RTL = $(filter-out $(foreach unit,$(GATE_UNITS),$(if $(filter port,$(unit)),rtl/bd_port.v,rtl/$(unit)/%)),\
	$(shell cat $(FLIST)))
GATE_SV = $(filter-out dv/top/bd_top_bind.sv,$(TOP_SV)) dv/gate/bd_gate_bind.sv
GATE_SIM_DIR = $(GATE_OUT)/sim-$(subst $(gate_empty) $(gate_empty),-,$(strip $(GATE_UNITS)))
GATE_SIM = $(GATE_SIM_DIR)/Vbd_gate_tb
GATE_SPLIT ?= 3000

gate-sim: gate-check
	@$(MAKE) --no-print-directory $(GATE_SIM)

# C++ at -O0 and without debug information, because gcc takes far longer over the gate netlists at -O1
# than the test runs. The RTL port still passes its parameters to a unit netlist, which has them built
# in, so the unknown parameter is waived. Verilator would join the C++ files into one group per build job
# and write functions of many thousand lines, and one gcc process then needs several GB, so the
# functions and files are split small and every file is compiled on its own.
$(GATE_SIM): $(foreach unit,$(GATE_UNITS),$(GATE_OUT)/plain/$(unit).v) dv/gate/bd_gate_macros.v dv/gate/bd_gate_bind.sv \
	$(wildcard dv/top/* dv/model/* rtl/*.v rtl/*/*.v rtl/include/*.vh)
	mkdir -p $(GATE_SIM_DIR)
	ulimit -v $(GATE_MEMORY) && verilator --cc --exe --main --timing --assert --x-initial unique --timescale 1ps/1fs \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND -j $(GATE_JOBS) --output-groups 0 \
	  --output-split $(GATE_SPLIT) --output-split-cfuncs $(GATE_SPLIT) --output-split-ctrace $(GATE_SPLIT) --top-module bd_top_tb -Mdir $(GATE_SIM_DIR)/obj -o ../Vbd_gate_tb \
	  -Irtl/include -Idv/top $(if $(filter pcs,$(GATE_UNITS)),+define+BD_GATE_PCS) $(if $(filter mtx,$(GATE_UNITS)),+define+BD_GATE_MTX) dv/top/bd_top.vlt $(GATE_RTL) \
	  $(foreach unit,$(GATE_UNITS),$(GATE_OUT)/plain/$(unit).v) dv/gate/bd_gate_macros.v \
	  $(GATE_SV) $(abspath $(TOP_C)) -CFLAGS "-I$(abspath dv/model)" -LDFLAGS "-lz -lpthread"
	ulimit -v $(GATE_MEMORY) && $(MAKE) -C $(GATE_SIM_DIR)/obj -f Vbd_top_tb.mk -j $(GATE_JOBS) \
	  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL="-O0 -g0"

gate-test: gate-sim
	python3 dv/scripts/bd_top_run.py --sim $(GATE_SIM) --jobs 1 --target $@ --out $(GATE_SIM_DIR)/test $(GATE_TEST)
