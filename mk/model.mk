# Hsiao table check and Murphi models

MODEL_BUILD   := $(BUILD)/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

.PHONY: test-ecc model-protocol model-pipeline

TEST_TARGETS  += test-ecc
MODEL_TARGETS += model-protocol model-pipeline

test-ecc:
	python3 dv/ecc/check_hsiao.py rtl/chx_hsiao.vh

# A verifier run passes only on its own completion lines, so a crash or
# time-out fails the target as well as a reported error. Scalarset schedules
# are off because tracing them permutes all ten network slots per state.
define run_model
	@command -v rumur >/dev/null || { echo "rumur not found (apt-get install rumur)"; exit 1; }
	@command -v gcc >/dev/null || { echo "gcc not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	rumur --threads $(MODEL_THREADS) --colour off --scalarset-schedules off --pack-state off \
	  --output $(MODEL_BUILD)/$(1).c dv/model/$(1).m
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; status=$$?; \
	  grep -v "explored in" $(MODEL_BUILD)/$(1).log; exit $$status
	@grep -q "No error found" $(MODEL_BUILD)/$(1).log
	@grep -q "states, .* rules fired" $(MODEL_BUILD)/$(1).log
endef

model-protocol:
	$(call run_model,chx_protocol)

model-pipeline:
	$(call run_model,chx_pipeline)
