# Tool commands

# Edit these lines, and the macros below, to run the project on other tools.
SIMULATOR ?= poppy
SYNTHESIS ?= gatesyn
VERILATOR ?= verilator
SLANG     ?= slang

# Build and run one simulation, keeping its exit status
#   $(call SIM_RUN,files.f,top,seed,out dir,plusargs)
# The log is written to <out dir>/sim.log and echoed as the test runs.
# <out dir>/sim.outcome holds "ran" once the sources were built and run,
# "refused" where they did not build, and "unknown" where the simulator left
# no status, so that a build error can be told from a failed test.
SIM_RUN = echo "sim: $(2), seed $(3), log $(4)/sim.log" && mkdir -p $(4) && \
	rm -f $(4)/sim.run $(4)/sim.outcome && \
	{ $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) --status $(4)/sim.run $(5) 2>&1; \
	  echo $$? > $(4)/sim.status; } | tee $(4)/sim.log && \
	case "`head -n 1 $(4)/sim.run 2>/dev/null`" in \
	  refused) echo refused ;; ran*) echo ran ;; *) echo unknown ;; esac > $(4)/sim.outcome && \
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

# Synthesize one top for ASAP7 at the slow corner
#   $(call SYNTH_RUN,files.f,top,constraints.sdc,out dir)
# The netlist, the tool's reports and summary.txt go to the output folder. The
# clock's slack by the tool's layout estimate (note FLOW-040) is added to the
# summary as clock_slack_ps.
SYNTH_RUN = echo "synth: $(2), log $(4)/synth.log" && mkdir -p $(4) && \
	rm -f $(4)/summary.txt && \
	{ NUM_CORES=`nproc` $(SYNTHESIS) tools/synth.tcl $(1) $(2) $(3) $(4) 2>&1; \
	  echo $$? > $(4)/synth.status; } | tee $(4)/synth.log && \
	( exit `cat $(4)/synth.status` ) && \
	slack=`sed -n -e 's/^Note: \[FLOW-040\] .* met with \([0-9.]*\) ps to spare.*/\1/p' \
		-e 's/^Note: \[FLOW-040\] .* missed by \([0-9.]*\) ps.*/-\1/p' $(4)/synth.log` && \
	if [ -n "$$slack" ]; then sed -i "/^end$$/i clock_slack_ps\t$$slack" $(4)/summary.txt; fi
