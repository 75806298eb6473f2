# Tool commands

# Edit these lines, and the macros below, to run the project on other tools.
SIMULATOR ?= poppy
SYNTHESIS ?= gatesyn
VERILATOR ?= verilator
SLANG     ?= slang

# Build and run one simulation, keeping its exit status
#   $(call SIM_RUN,files.f,top,seed,out dir,plusargs)
# The log is written to <out dir>/sim.log and echoed as the test runs.
SIM_RUN = echo "sim: $(2), seed $(3), log $(4)/sim.log" && mkdir -p $(4) && \
	{ $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) $(5) 2>&1; \
	  echo $$? > $(4)/sim.status; } | tee $(4)/sim.log && \
	( exit `cat $(4)/sim.status` )

# The same from a random two-state start of every instance of one module
#   $(call SIM_RUN_RAND,files.f,top,seed,out dir,plusargs,dut module)
SIM_RUN_RAND = $(call SIM_RUN,$(1),$(2),$(3),$(4),--two-state=random:$(3) --two-state-module $(6) $(5))

# Check that the design elaborates with no latch, loop, undriven or multiply driven net
#   $(call ELAB_RUN,files.f,top,out dir)
ELAB_RUN = echo "elab: $(2), log $(3)/elab.log" && mkdir -p $(3) && \
	{ $(SYNTHESIS) lint --top $(2) --rules chip --no-latches -f $(1) 2>&1; \
	  echo $$? > $(3)/elab.status; } | tee $(3)/elab.log && \
	( exit `cat $(3)/elab.status` )

# Lint with two front ends
#   $(call LINT_RUN,files.f,top,waivers.vlt)
LINT_RUN = $(VERILATOR) --lint-only -Wall --top-module $(2) $(3) -f $(1) && \
	$(SLANG) --top $(2) -f $(1)
