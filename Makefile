# gebze-nbbo build and check targets

SHELL := /bin/bash
BUILDS := nbbo montage
BUILD_DIR := build
RTL_LIST := rtl/gz.f
TOP := gz_nbbo_top

build_param = $(if $(filter montage,$(1)),1,0)

.PHONY: all lint lint-verilator lint-slang elab test formal mutants clean

all: lint elab test

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_LIST) --top-module $(TOP) \
	    -GBUILD=$$( [ $$build = montage ] && echo 1 || echo 0 ) || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang $$build"; \
	  slang -f $(RTL_LIST) --top $(TOP) -Weverything -Wno-unused-def -Wno-padding \
	    -G BUILD=$$( [ $$build = montage ] && echo 1 || echo 0 ) -q || exit 1; \
	done

# Formal proofs
formal:
	@python3 formal/run_formal.py

# Mutation runs of units whose tests pass
mutants:
	@python3 dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD_DIR)

include tools/flow.mk
include dv/dv.mk
