# Credit gate and balance proofs

CBF_PROOF := $(abspath $(BUILD))/formal/cbf

# The gate proof is unbounded. The balance identity is bounded, because every solver here stalls
# on its induction step, the sum of the update terms taken in two different orders. Its depth is 7,
# because with CREDIT_EN free and the session start and lower-buffer holds, depth 8 ran past two
# minutes where depth 7 takes about 40 seconds.
CBF_PROOF_gate := every start sent fits the balance of its class (unbounded, k-induction), depth
CBF_PROOF_balance := per class, held plus in flight equals the buffer (bounded from reset), depth

# Run each task, then the cover task to show that the properties are not vacuous
.PHONY: formal-cbf
formal-cbf:
	@mkdir -p $(CBF_PROOF)
	@for task in gate balance cover; do \
	  echo "formal-cbf: sby credit.sby $$task"; \
	  (cd formal/cbf && sby -f -d $(CBF_PROOF)/$$task credit.sby $$task) > $(CBF_PROOF)/$$task.log 2>&1; \
	  status=$$?; grep -E 'summary: (engine|failed|Elapsed clock)|DONE' $(CBF_PROOF)/$$task.log | sed 's/^.*\] //'; \
	  if [ $$status -ne 0 ]; then echo "FAIL formal-cbf: $$task did not pass"; exit 1; fi; \
	done
	@echo "PASS formal-cbf: bd_cbf_tx with two classes and 8-bit counts, partner counts free:"
	@echo "  $(CBF_PROOF_gate) $$(sed -n 's/^gate: depth //p' formal/cbf/credit.sby)"
	@echo "  $(CBF_PROOF_balance) $$(sed -n 's/^balance: depth //p' formal/cbf/credit.sby)"
