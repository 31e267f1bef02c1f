# gebze-nbbo build and check targets

SHELL := /bin/bash
BUILDS := nbbo montage
BUILD_DIR := build
RTL_LIST := rtl/gz.f
TOP := gz_nbbo_top
FEED_RTL_LIST := rtl/gz_feed.f
FEED_TOP := gz_feed_top

build_param = $(if $(filter montage,$(1)),1,0)

.PHONY: all lint lint-format lint-verilator lint-slang lint-feed elab test formal formal-seq-isolation-deep formal-seq-order-proof mutants feed-mutants model clean

all: lint elab test

# Lint every shipped build and check the RTL's formatting
lint: lint-format lint-verilator lint-slang lint-feed

# The formatter cannot parse `pragma lines and then passes the file unread,
# so each file is checked as a copy with those lines made comments, and any
# syntax error fails the check.
lint-format:
	@echo "lint: verible format check of rtl/"
	@mkdir -p $(BUILD_DIR)/lint
	@status=0; \
	for file in rtl/*.sv rtl/macros/*.sv; do \
	  copy=$(BUILD_DIR)/lint/$$(basename $$file); \
	  sed 's/^\([[:space:]]*\)`pragma /\1\/\/ pragma /' $$file > $$copy; \
	  verible-verilog-format --verify $$copy > /dev/null 2> $$copy.err || { echo "lint: $$file is not formatted"; status=1; }; \
	  if grep -q "syntax error" $$copy.err; then echo "lint: $$file cannot be parsed"; status=1; fi; \
	done; \
	exit $$status

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(RTL_LIST) --top-module $(TOP) \
	    -GBUILD=$$( [ $$build = montage ] && echo 1 || echo 0 ) || exit 1; \
	done

# Sized casts of integer constants are signed, and every such operand in the
# design is a nonnegative constant, so sign-compare and sign-conversion are off.
# Package items that only some units use are not warned about either.
SLANG_WAIVERS := -Wno-unused-def -Wno-sign-compare -Wno-sign-conversion -Wno-unused-package-typedef \
  -Wno-unused-package-parameter

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang $$build"; \
	  slang -f $(RTL_LIST) --top $(TOP) -Weverything $(SLANG_WAIVERS) --error-limit 50 \
	    -G BUILD=gz_pkg::BUILD_$$(echo $$build | tr a-z A-Z) -q -Werror || exit 1; \
	done

# Lint the feed handler, which is built alone from its own file list
lint-feed:
	@echo "lint: verilator feed"
	@verilator --lint-only -Wall lint/verilator.vlt -f $(FEED_RTL_LIST) --top-module $(FEED_TOP)
	@echo "lint: slang feed"
	@slang -f $(FEED_RTL_LIST) --top $(FEED_TOP) -Weverything $(SLANG_WAIVERS) --error-limit 50 -q -Werror

# Formal proofs
formal:
	@python3 formal/run_formal.py

# Run the sequencer isolation check deeper than CI does, on a generated copy
SEQ_DEEP_DEPTH ?= 25
SEQ_DEEP_DIR ?= $(BUILD_DIR)/formal-deep
SEQ_DEEP_NAME = seq_isolation_depth$(SEQ_DEEP_DEPTH)

formal-seq-isolation-deep:
	@mkdir -p $(SEQ_DEEP_DIR)
	@sed -e 's/^depth .*/depth $(SEQ_DEEP_DEPTH)/' -e 's|^\.\./\.\./|$(CURDIR)/|' \
	  -e 's|^seq_formal\.sv$$|$(CURDIR)/formal/sequencer/seq_formal.sv|' \
	  formal/sequencer/seq_isolation.sby > $(SEQ_DEEP_DIR)/$(SEQ_DEEP_NAME).sby
	@echo "formal: sequencer/seq_isolation at depth $(SEQ_DEEP_DEPTH), started $$(date -u +%H:%M:%S)"
	@start=$$(date +%s); \
	sby -f -d $(SEQ_DEEP_DIR)/$(SEQ_DEEP_NAME) $(SEQ_DEEP_DIR)/$(SEQ_DEEP_NAME).sby > $(SEQ_DEEP_DIR)/$(SEQ_DEEP_NAME).log 2>&1; \
	status=$$(cat $(SEQ_DEEP_DIR)/$(SEQ_DEEP_NAME)/status 2>/dev/null | cut -d' ' -f1); \
	echo "formal: sequencer/seq_isolation at depth $(SEQ_DEEP_DEPTH): $${status:-ERROR} ($$(( $$(date +%s) - start )) s)"; \
	[ "$$status" = PASS ]

# Prove the sequencer's order by k-induction, outside CI, on a generated copy
# CI runs the same harness as a bounded check from reset.
SEQ_ORDER_DIR ?= $(BUILD_DIR)/formal-order

formal-seq-order-proof:
	@mkdir -p $(SEQ_ORDER_DIR)
	@sed -e 's/^mode .*/mode prove/' -e 's/^depth .*/depth 2/' -e 's/^abc bmc3 -c$$/smtbmc bitwuzla/' \
	  -e 's|^\.\./\.\./|$(CURDIR)/|' -e 's|^seq_formal\.sv$$|$(CURDIR)/formal/sequencer/seq_formal.sv|' \
	  formal/sequencer/seq_order.sby > $(SEQ_ORDER_DIR)/seq_order_proof.sby
	@echo "formal: sequencer/seq_order by k-induction, started $$(date -u +%H:%M:%S)"
	@start=$$(date +%s); \
	sby -f -d $(SEQ_ORDER_DIR)/seq_order_proof $(SEQ_ORDER_DIR)/seq_order_proof.sby > $(SEQ_ORDER_DIR)/seq_order_proof.log 2>&1; \
	status=$$(cat $(SEQ_ORDER_DIR)/seq_order_proof/status 2>/dev/null | cut -d' ' -f1); \
	echo "formal: sequencer/seq_order by k-induction: $${status:-ERROR} ($$(( $$(date +%s) - start )) s)"; \
	[ "$$status" = PASS ]

# Mutation runs of units whose tests pass, both blocks
mutants:
	@python3 dv/mutants/run_mutants.py

feed-mutants:
	@python3 dv/mutants/run_mutants.py --block feed

clean:
	rm -rf $(BUILD_DIR)

include formal/murphi/model.mk
include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk
include dv/dv.mk
