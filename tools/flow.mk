# Synthesis-tool steps of the build

GATESYN ?= gatesyn

# Elaborate both builds and refuse latches, loops and bad drivers
elab:
	@for build in $(BUILDS); do \
	  echo "elab: $$build"; \
	  $(GATESYN) lint --top $(TOP) --rules chip --no-latches -f $(RTL_LIST) \
	    -G BUILD=$$( [ $$build = montage ] && echo 1 || echo 0 ) || exit 1; \
	done
