# Chuxiong-HN build and test entry points

SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD   ?= build
JOBS    ?= 4

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Verilator builds go through ccache when it is installed. Every build compiles the same runtime
# library, and a mutant's copy shares most of its generated C++ with the unmutated build.
ifeq ($(origin OBJCACHE),undefined)
  OBJCACHE := $(if $(shell command -v ccache),ccache)
endif
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

RTL_INC   := -Irtl
VL_WARN   := -Wall
VL_SIM    := --binary --timing --assert -j $(JOBS) --x-initial unique --x-assign unique \
             -Wno-fatal -CFLAGS -O1 -Idv/tb -Idv/sva

TEST_TARGETS :=
LINT_TARGETS :=
ELAB_TARGETS :=
MODEL_TARGETS :=

.PHONY: all lint test elab model clean print-targets
all: lint test elab mutants formal

include $(sort $(wildcard mk/*.mk))

lint: $(LINT_TARGETS)
test: $(TEST_TARGETS)
elab: $(ELAB_TARGETS)
model: $(MODEL_TARGETS)

print-targets:
	@echo test-top test-tracker mutants $(filter-out test-top test-tracker,$(TEST_TARGETS)) $(ELAB_TARGETS) \
	  $(LINT_TARGETS) formal

clean:
	rm -rf $(BUILD)
