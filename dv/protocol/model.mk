# Protocol model of budget sharing, outside CI
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

.PHONY: model
model:
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found; install the Debian package rumur"; exit 1; }
	@$(PYTHON) dv/protocol/run_model --build $(BUILD)/model --rumur $(RUMUR) --cc $(MODEL_CC) \
	  --threads $(MODEL_THREADS) --timeout $(MODEL_TIMEOUT) $(if $(MODEL_RUN),--only $(MODEL_RUN))
