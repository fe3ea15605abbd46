# Clock crossing reset and word crossing proofs

BUILD ?= build
CDC_FORMAL := $(abspath $(BUILD))/formal/cdc
CDC_TASKS := w2r3 w3r2 w3r4 w4r3 late_w2r3 late_w3r2 late_w3r4 late_w4r3 reach
CDC_DEPTH := $(shell sed -n 's/^depth //p' formal/cdc/bd_cdc_cross.sby)
CDC_WORD_TASKS := word_w2r3 word_w3r2 word_w3r4 word_w4r3 word_reach
CDC_WORD_DEPTH := $(shell sed -n 's/^depth //p' formal/cdc/bd_cdc_word.sby)

.PHONY: formal-cdc
formal-cdc:
	@mkdir -p $(CDC_FORMAL)
	@for task in $(CDC_TASKS); do \
	  echo "formal-cdc: task $$task, $(CDC_DEPTH) steps"; \
	  sby -f -d $(CDC_FORMAL)/$$task formal/cdc/bd_cdc_cross.sby $$task > $(CDC_FORMAL)/$$task.log 2>&1; \
	  status=$$?; tail -n 1 $(CDC_FORMAL)/$$task.log; \
	  if [ $$status -ne 0 ]; then exit 1; fi; \
	done; \
	for task in $(CDC_WORD_TASKS); do \
	  echo "formal-cdc: task $$task, $(CDC_WORD_DEPTH) steps"; \
	  sby -f -d $(CDC_FORMAL)/$$task formal/cdc/bd_cdc_word.sby $$task > $(CDC_FORMAL)/$$task.log 2>&1; \
	  status=$$?; tail -n 1 $(CDC_FORMAL)/$$task.log; \
	  if [ $$status -ne 0 ]; then exit 1; fi; \
	done
