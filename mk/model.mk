# Hsiao table check and Murphi models

MODEL_BUILD   := $(BUILD)/model
MODEL_THREADS ?= 3
MODEL_TIMEOUT ?= 300

.PHONY: test-ecc model-protocol model-rebuild model-cluster-excl model-urgent model-grant-hold \
  model-pipeline model-rebuild-hang model-rebuild-hold-hang model-rdq-early-end

TEST_TARGETS  += test-ecc
MODEL_TARGETS += model-protocol model-rebuild model-cluster-excl model-urgent model-grant-hold \
  model-pipeline model-rebuild-hang model-rebuild-hold-hang model-rdq-early-end

test-ecc:
	python3 dv/ecc/check_hsiao.py rtl/chx_hsiao.vh rtl/chx_hsiao72.vh

# The message model takes its run from constants that the target rewrites in
# a copy, given as NAME=VALUE. A constant missing from the model fails the
# target instead of running the default.
define model_copy
	@mkdir -p $(MODEL_BUILD)
	@cp dv/model/chx_protocol.m $(MODEL_BUILD)/$(1).m
	@for setting in $(2); do \
	  name=$${setting%%=*}; value=$${setting#*=}; \
	  grep -q "^  $$name: " $(MODEL_BUILD)/$(1).m || { echo "$$name not found in the model"; exit 1; }; \
	  sed -i "s/^  $$name: .*;/  $$name: $$value;/" $(MODEL_BUILD)/$(1).m; \
	done

endef

# A verifier run passes only on its own completion lines, so a crash or
# time-out fails the target as well as a reported error. Scalarset schedules
# are off because tracing them permutes all the network slots per state.
define run_model
	@command -v rumur >/dev/null || { echo "rumur not found (apt-get install rumur)"; exit 1; }
	@command -v gcc >/dev/null || { echo "gcc not found"; exit 1; }
	@mkdir -p $(MODEL_BUILD)
	rumur --threads $(MODEL_THREADS) --colour off --scalarset-schedules off --pack-state off \
	  --output $(MODEL_BUILD)/$(1).c $(2)
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; status=$$?; \
	  grep -v "explored in" $(MODEL_BUILD)/$(1).log; exit $$status
	@grep -q "No error found" $(MODEL_BUILD)/$(1).log
	@grep -q "states, .* rules fired" $(MODEL_BUILD)/$(1).log
endef

# A run that must find an error. One thread keeps the search order, and so
# the trace, the same from run to run.
define trace_model
	@command -v rumur >/dev/null || { echo "rumur not found (apt-get install rumur)"; exit 1; }
	rumur --threads 1 --colour off --scalarset-schedules off --pack-state off --counterexample-trace full \
	  --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1; \
	  test $$? -ne 124 || { echo "time-out"; exit 1; }
endef

# The state at the end of a deadlock trace
define last_state
	@grep -q "^	deadlock" $(MODEL_BUILD)/$(1).log || { echo "no deadlock found"; exit 1; }
	@sed -n '/^Rule/h; /^Rule/!H; $${x;p}' $(MODEL_BUILD)/$(1).log > $(MODEL_BUILD)/$(1).last
endef

model-protocol:
	$(call model_copy,chx_protocol,RUN=0)
	$(call run_model,chx_protocol,$(MODEL_BUILD)/chx_protocol.m)

model-rebuild:
	$(call model_copy,chx_protocol_rebuild,RUN=1)
	$(call run_model,chx_protocol_rebuild,$(MODEL_BUILD)/chx_protocol_rebuild.m)

model-cluster-excl:
	$(call model_copy,chx_protocol_excl,RUN=2)
	$(call run_model,chx_protocol_excl,$(MODEL_BUILD)/chx_protocol_excl.m)

model-urgent:
	$(call model_copy,chx_protocol_urgent,RUN=3)
	$(call run_model,chx_protocol_urgent,$(MODEL_BUILD)/chx_protocol_urgent.m)

model-grant-hold:
	$(call model_copy,chx_protocol_hold,RUN=4)
	$(call run_model,chx_protocol_hold,$(MODEL_BUILD)/chx_protocol_hold.m)

model-pipeline:
	$(call run_model,chx_pipeline,dv/model/chx_pipeline.m)

# With the credit reserve off and a two-entry buffer, the rebuild run must
# end in the hang of a full request buffer, with the rebuild unfinished and a
# request parked in the deadlocked state.
model-rebuild-hang:
	$(call model_copy,chx_protocol_hang,RUN=1 REQ_BUF=2 GENERAL_CREDITS=1 COPYBACK_CREDITS=1)
	$(call trace_model,chx_protocol_hang)
	$(call last_state,chx_protocol_hang)
	@grep -q "^rebuild:RB_ANSWERS" $(MODEL_BUILD)/chx_protocol_hang.last || { echo "the deadlock is not in a rebuild"; exit 1; }
	@grep -q "^trk\[.*\]\.st:T_PARK" $(MODEL_BUILD)/chx_protocol_hang.last || { echo "no parked request in the deadlock"; exit 1; }
	@grep "^Rule" $(MODEL_BUILD)/chx_protocol_hang.log
	@grep "states, .* rules fired" $(MODEL_BUILD)/chx_protocol_hang.log

# With the grant hold kept on during a rebuild, the rebuild run must hang
# with a request parked, the general grant due and a copy-back retry owed
# that the rebuild waits for.
model-rebuild-hold-hang:
	$(call model_copy,chx_protocol_hold_hang,RUN=1 HOLD_IN_REBUILD=true)
	$(call trace_model,chx_protocol_hold_hang)
	$(call last_state,chx_protocol_hold_hang)
	@grep -q "^rebuild:RB_ANSWERS" $(MODEL_BUILD)/chx_protocol_hold_hang.last || { echo "the deadlock is not in a rebuild"; exit 1; }
	@grep -q "^trk\[.*\]\.st:T_PARK" $(MODEL_BUILD)/chx_protocol_hold_hang.last || { echo "no parked request in the deadlock"; exit 1; }
	@grep -q "^gen_due:true" $(MODEL_BUILD)/chx_protocol_hold_hang.last || { echo "no general grant due in the deadlock"; exit 1; }
	@grep -q "^owed\[.*\]\[CPB\]:1" $(MODEL_BUILD)/chx_protocol_hold_hang.last || { echo "no copy-back retry owed in the deadlock"; exit 1; }
	@grep "^Rule" $(MODEL_BUILD)/chx_protocol_hold_hang.log
	@grep "states, .* rules fired" $(MODEL_BUILD)/chx_protocol_hold_hang.log

# A read-queue entry that ends with its CompData instead of at its CompAck
# must be caught, either as a CompAck that finds its entry gone or reused, or
# as a snoop that overtakes the requester's data and breaks ownership.
model-rdq-early-end:
	$(call model_copy,chx_protocol_early,RUN=2 RDQ_END_AT_R=true)
	$(call trace_model,chx_protocol_early)
	@! grep -q "No error found" $(MODEL_BUILD)/chx_protocol_early.log || { echo "no error found"; exit 1; }
	@grep -E "CompAck for a read-queue entry that has ended|CompAck of another read|one writer or many readers|every cached line has a snoop-filter entry" \
	  $(MODEL_BUILD)/chx_protocol_early.log | head -1 | grep . || { echo "the early end was not caught"; exit 1; }
	@grep "states, .* rules fired" $(MODEL_BUILD)/chx_protocol_early.log
