# Retry protocol models

# Run alone, BUILD is the model folder itself. Called from the top Makefile,
# BUILD is the build root given relative to the repository.
ifeq ($(MAKELEVEL),0)
BUILD ?= ../build/model
OUT := $(BUILD)
else
OUT := $(if $(filter /%,$(BUILD)),$(BUILD),../$(BUILD))/model
endif

MODELS := retry_messages retry_pipeline
LIMIT := 300
CFLAGS := -O2 -mcx16

.PHONY: all clean $(MODELS)

all: $(MODELS)
	@echo "model: $(words $(MODELS)) models passed"

# Generate, compile and check one model, failing on an error or a run past the limit
$(MODELS): %:
	@command -v rumur > /dev/null || { echo "model: rumur not found (apt package rumur)"; exit 1; }
	@mkdir -p $(OUT)
	@echo "model: $@"
	rumur $@.m --output $(OUT)/$@.c
	cc $(CFLAGS) -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@start=$$(date +%s); \
	timeout $(LIMIT) $(OUT)/$@ > $(OUT)/$@.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -A2 "State Space Explored" $(OUT)/$@.log | tail -1; \
	echo "model: $@ took $$((end - start)) s"; \
	if [ $$rc -eq 124 ]; then echo "model: $@ ran past $(LIMIT) s"; exit 1; fi; \
	if [ $$rc -ne 0 ] || ! grep -q "No error found" $(OUT)/$@.log; then \
	  grep -A3 "error trace for" $(OUT)/$@.log | head -4; \
	  echo "model: $@ failed, trace in $(OUT)/$@.log"; exit 1; fi

clean:
	rm -rf $(OUT)
