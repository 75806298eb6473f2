# Tool commands

# Edit these lines, and the macros below, to run the project on other tools.
SIMULATOR ?= poppy
SYNTHESIS ?= gatesyn
VERILATOR ?= verilator
SLANG     ?= slang
PLACE_ROUTE ?= /usr/local/bin/laypnr
EQUIVALENCE ?= eqcheck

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
#   $(call SYNTH_RUN,files.f,top,constraints.sdc,out dir[,stages dir[,kept modules[,parameters]]])
# The netlist, the tool's reports and summary.txt go to the output folder. The
# clock's slack by the tool's layout estimate (note FLOW-040) is added to the
# summary as clock_slack_ps. With a stages folder, the inner stages that guide
# the equivalence check are written there. Kept modules stay apart in the
# netlist, with the ports of their source. Parameters of the top are given as
# NAME=VALUE words. A constraint that the tool did not apply as written (a
# warning of its SDC group) fails the run, since it only warns and goes on.
SYNTH_RUN = echo "synth: $(2), log $(4)/synth.log" && mkdir -p $(4) && \
	rm -f $(4)/summary.txt && \
	{ NUM_CORES=`nproc` SYNTH_KEEP_MODULES="$(6)" SYNTH_PARAMETERS="$(7)" $(SYNTHESIS) tools/synth.tcl $(1) $(2) $(3) $(4) $(5) 2>&1; \
	  echo $$? > $(4)/synth.status; } | tee $(4)/synth.log && \
	( exit `cat $(4)/synth.status` ) && \
	if grep -q '^Warning: \[SDC-' $(4)/synth.log; then \
		echo "synth: FAILED: constraints that did not apply as written:"; \
		grep '^Warning: \[SDC-' $(4)/synth.log; false; \
	fi && \
	slack=`sed -n -e 's/^Note: \[FLOW-040\] .* met with \([0-9.]*\) ps to spare.*/\1/p' \
		-e 's/^Note: \[FLOW-040\] .* missed by \([0-9.]*\) ps.*/-\1/p' $(4)/synth.log` && \
	if [ -n "$$slack" ]; then sed -i "/^end$$/i clock_slack_ps\t$$slack" $(4)/summary.txt; fi

# Place and route one netlist under OpenROAD-flow-scripts
#   $(call PNR_RUN,config.mk,top,netlist,constraints.sdc,work dir)
# The netlist and constraints are copied in as the flow's synthesis results,
# so the flow starts at its floorplan and never runs its own synthesis. The
# flow's logs, reports and results go under the work folder, its output to
# <work dir>/flow.log. PNR_CORES sets the threads of each step. Once the flow
# has passed, the databases of its inner stages and the final step's own
# copies are deleted, which bounds the disk that a full run takes; the final
# layout, netlist, reports and logs stay, and a failed flow keeps every stage.
PNR_CORES ?= 4
PNR_RESULTS = $(abspath $(1))/results/asap7/$(2)/base
PNR_RUN = echo "pnr: $(2), log $(5)/flow.log" && \
	rm -rf $(5) && mkdir -p $(call PNR_RESULTS,$(5),$(2)) && \
	cp $(3) $(call PNR_RESULTS,$(5),$(2))/1_2_yosys.v && \
	cp $(4) $(call PNR_RESULTS,$(5),$(2))/1_2_yosys.sdc && \
	start=`date +%s` && \
	{ env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
		-C $(5) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath $(1)) \
		WORK_HOME=$(abspath $(5)) DESIGN_NAME=$(2) \
		ION_NETLIST=$(call PNR_RESULTS,$(5),$(2))/1_2_yosys.v \
		OPENROAD_EXE=$(PLACE_ROUTE) NUM_CORES=$(PNR_CORES) \
		-o $(call PNR_RESULTS,$(5),$(2))/1_2_yosys.v \
		-o $(call PNR_RESULTS,$(5),$(2))/1_2_yosys.sdc finish > $(5)/flow.log 2>&1; \
	  echo $$? > $(5)/flow.status; } && \
	echo "pnr: $(2) flow ended with status `cat $(5)/flow.status` in $$((`date +%s` - start)) s" && \
	if [ "`cat $(5)/flow.status`" = 0 ]; then rm -f $(call PNR_RESULTS,$(5),$(2))/[1-5]_*.odb $(call PNR_RESULTS,$(5),$(2))/6_1_*; fi && \
	( exit `cat $(5)/flow.status` )

# Prove a netlist equal to its source
#   $(call EQUIV_RUN,files.f,top,netlist,stages dir,work dir,budget in s[,parameters])
# The stages are those of the synthesis run that wrote the netlist before
# layout, and the parameters those that it gave the top. Only a proof passes:
# a difference, no answer within the budget or a check that did not run
# fails.
EQUIV_RUN = EQUIV_PARAMETERS="$(7)" SYNTHESIS=$(SYNTHESIS) EQUIVALENCE=$(EQUIVALENCE) \
	bash tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6)

# Prove one module that a netlist keeps apart equal to its source, with the
# parameters that the design gives it where a design is named
#   $(call EQUIV_UNIT_RUN,files.f,design or empty,module,netlist,stages dir,work dir,budget in s)
EQUIV_UNIT_RUN = EQUIV_ELAB_TOP="$(2)" SYNTHESIS=$(SYNTHESIS) EQUIVALENCE=$(EQUIVALENCE) \
	bash tools/equiv.sh $(1) $(3) $(4) $(5) $(6) $(7)

# Prove the top level of a netlist that keeps some modules apart equal to its
# source, with those modules as black boxes on both sides
#   $(call EQUIV_PARTS_RUN,files.f,top,modules,netlist,stages dir,work dir,budget in s)
EQUIV_PARTS_RUN = EQUIV_BOXES="$(3)" SYNTHESIS=$(SYNTHESIS) EQUIVALENCE=$(EQUIVALENCE) \
	bash tools/equiv.sh $(1) $(2) $(4) $(5) $(6) $(7)

# Prove a routed netlist equal to the synthesized netlist that was laid out,
# register by register
#   $(call EQUIV_NETLISTS_RUN,synthesized netlist,top,routed netlist,work dir,budget in s)
EQUIV_NETLISTS_RUN = EQUIVALENCE=$(EQUIVALENCE) \
	bash tools/equiv_netlists.sh $(1) $(2) $(3) $(4) $(5)

# Simulate a netlist of ASAP7 cells from unknown state
#   $(call GATE_SIM_RUN,files.f,netlist,top,seed,out dir,plusargs)
# The cells run as the kit's models without delays or timing checks, so every
# flip-flop and macro word starts unknown.
ASAP7_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
	asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
	asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
	asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_SIM_RUN = $(call SIM_RUN,$(1) $(2) $(ASAP7_CELL_MODELS) -nospecify --timescale 1ns/1ps,$(3),$(4),$(5),$(6))
