# Clock crossing pointer proof

BUILD ?= build
CDC_FORMAL := $(abspath $(BUILD))/formal/cdc
CDC_TASKS := w2r3 w3r2 w3r4 w4r3

.PHONY: formal-cdc
formal-cdc:
	@mkdir -p $(CDC_FORMAL)
	@for task in $(CDC_TASKS); do \
	  echo "proving bd_cdc_ptr at ratio $$task"; \
	  sby -f -d $(CDC_FORMAL)/$$task formal/cdc/bd_cdc_ptr.sby $$task > $(CDC_FORMAL)/$$task.log 2>&1; \
	  status=$$?; tail -n 1 $(CDC_FORMAL)/$$task.log; \
	  if [ $$status -ne 0 ]; then exit 1; fi; \
	done
