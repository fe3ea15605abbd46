# Retry mutant equivalence proofs

LLR_EQUIV := $(abspath $(BUILD))/formal/llr
LLR_EQUIV_ROWS := 32 34 35
# Rows whose proof has passed
LLR_EQUIV_PROVED := 32 34 35
LLR_EQUIV_FREE := free_ram_1p.v free_ram_1r1w.v free_llr_cnt.v
LLR_EQUIV_SKIP := bd_ram_model|bd_ram_1p|bd_ram_1r1w|bd_llr_cnt

# Register whose reset value each row changes; it is the only register left unpaired
LLR_EQUIV_REG_32 := u_tx.timeout_count
LLR_EQUIV_REG_34 := u_sess.rx_up
LLR_EQUIV_REG_35 := u_tx.arrive

# The timeout counts of row 32 differ after reset until the first cycle with the session down,
# so its induction needs the invariant that they agree while the session is live. A probe bound
# into both copies shows the count only then, and the miter compares the probes.
LLR_EQUIV_PROBE_32 := timeout_probe.sv
LLR_EQUIV_PAIR_32 := u_tx.u_timeout_probe.live_count

# The receive session flags of row 34 differ in the first cycle after reset, while the registered
# mode is still off, and the flag is read only with the mode on. The probe shows the flag only
# then, which closes the induction in the same way.
LLR_EQUIV_PROBE_34 := rx_up_probe.sv
LLR_EQUIV_PAIR_34 := u_sess.u_rx_up_probe.live_rx_up

# List the unit's sources from a tree, with the RAMs and the count table left free, and a row's probe
llr_equiv_list = { grep -vE '$(LLR_EQUIV_SKIP)' $(1)/rtl/llr/llr.f | sed 's|^|$(1)/|'; \
	for file in $(LLR_EQUIV_FREE) $(2); do echo $(abspath formal/llr)/$$file; done; \
	echo '-I$(1)/rtl/include'; }

.PHONY: formal-llr $(addprefix formal-llr-m,$(LLR_EQUIV_ROWS))
formal-llr: $(addprefix formal-llr-m,$(LLR_EQUIV_PROVED))

$(addprefix formal-llr-m,$(LLR_EQUIV_ROWS)): formal-llr-m%:
	@rm -rf $(LLR_EQUIV)/m$*
	@mkdir -p $(LLR_EQUIV)/m$*
	@echo "formal-llr-m$*: applying mutant row $* to a copy"
	@python3 scripts/mutants.py copy $* $(LLR_EQUIV)/m$*/gate
	@$(call llr_equiv_list,$(abspath .),$(LLR_EQUIV_PROBE_$*)) > $(LLR_EQUIV)/m$*/gold.f
	@$(call llr_equiv_list,$(LLR_EQUIV)/m$*/gate,$(LLR_EQUIV_PROBE_$*)) > $(LLR_EQUIV)/m$*/gate.f
	@cp formal/llr/*.ys formal/llr/equiv.sby $(LLR_EQUIV)/m$*/
	@echo 'expose -dff w:* w:$(LLR_EQUIV_REG_$*) %d' > $(LLR_EQUIV)/m$*/correspond.ys
	@$(if $(LLR_EQUIV_PAIR_$*),echo 'expose w:$(LLR_EQUIV_PAIR_$*)' >> $(LLR_EQUIV)/m$*/correspond.ys)
	@echo "formal-llr-m$*: building the miter of the retry unit against row $*"
	cd $(LLR_EQUIV)/m$* && TMPDIR=/tmp yosys -q -l miter.log -s miter.ys
	@echo "formal-llr-m$*: proving the miter by induction"
	cd $(LLR_EQUIV)/m$* && sby -f equiv.sby > sby.log 2>&1; status=$$?; tail -n 3 sby.log; \
	  if [ $$status -ne 0 ]; then echo "FAIL formal-llr-m$*: proof not complete"; exit 1; fi
	@echo "PASS formal-llr-m$*: row $* is equivalent at the ports of bd_llr"

# Retry order, window, buffer and replay proofs. Each runs its proof task, then its cover task to
# show that the properties are not vacuous, and states the depth of the proof.
LLR_PROOF := $(abspath $(BUILD))/formal
LLR_PROOF_rx := bd_llr_rx with bd_llr_sess: frames delivered in order, never twice and never past E; E only moves forward
LLR_PROOF_tx := bd_llr_tx with bd_llr_sess at proof size: window, buffer fill, tail and replay reads never overrun; \
	replay starts at the NACKed number's beat and segment; the cumulative ACK only moves forward

.PHONY: formal-llr-rx formal-llr-tx
formal-llr-rx formal-llr-tx: formal-llr-%:
	@mkdir -p $(LLR_PROOF)/llr_$*
	@depth=$$(sed -n 's/^prove: depth //p' formal/llr/$*.sby); \
	for task in prove cover; do \
	  echo "formal-llr-$*: sby $*.sby $$task"; \
	  (cd formal/llr && sby -f -d $(LLR_PROOF)/llr_$*/$$task $*.sby $$task) > $(LLR_PROOF)/llr_$*/$$task.log 2>&1; \
	  status=$$?; grep -E 'summary: (engine|failed|Elapsed clock)|DONE' $(LLR_PROOF)/llr_$*/$$task.log | sed 's/^.*\] //'; \
	  if [ $$status -ne 0 ]; then echo "FAIL formal-llr-$*: $$task did not pass"; exit 1; fi; \
	done; \
	echo "PASS formal-llr-$*: $(LLR_PROOF_$*), unbounded by k-induction at depth $$depth"
