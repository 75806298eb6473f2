# Line, branch and cover point coverage under Verilator

COV_OUT        := $(abspath $(BUILD))/cov
COV_BIN        := $(COV_OUT)/bin
COV_RUN        := $(COV_OUT)/run
COV_MERGED     := $(COV_OUT)/merged.dat
COV_REPORT     := $(COV_OUT)/report.txt
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_LINE_MIN   ?= 90
COV_BRANCH_MIN ?= 90
COV_BUILD_JOBS ?= $(TEST_JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

# Compile the models at -O1, because gcc takes several times as long on their largest
# functions at Verilator's default -Os, and -O0 makes the tests run about three times slower
COV_OPT_FAST ?= -O1
COV_OPT_SLOW ?= -O0
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
	-Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS "OPT_FAST=$(COV_OPT_FAST) OPT_SLOW=$(COV_OPT_SLOW)" dv/cov/coverage.vlt

# Testbenches built with coverage, each a file list and its top module
COV_BENCHES := \
	dv/top/files.f:tb_ion_top \
	dv/top/files_q.f:tb_ion_top \
	dv/unit/ctrl/files.f:tb_ctrl \
	dv/unit/vermgr/files.f:tb_vermgr \
	dv/unit/stream/files.f:tb_stream \
	dv/unit/rob/files.f:tb_rob \
	dv/unit/memport/files.f:tb_memport \
	dv/unit/accmerge/files.f:tb_accmerge \
	dv/unit/accum/files.f:tb_accum \
	dv/unit/fifo/tb_fifo.f:tb_fifo \
	dv/unit/ram/tb_ram.f:tb_ram \
	dv/unit/ram/tb_ram_macros.f:tb_ram \
	dv/unit/fp32_add/files.f:tb_fp32_add

# Every top-level test of the regression that runs the whole block, and the unit tests
COV_TOP_TESTS = $(filter-out top-fp-steps top-ref-model top-bfm top-read-order top-verilator-smoke, \
	$(filter top-%,$(TESTS)))
COV_UNIT_TESTS := test-accmerge test-accmerge-random-start test-vermgr test-vermgr-random-start \
	test-ctrl test-ctrl-seed2 test-ctrl-random-start test-stream test-stream-random-start \
	test-rob test-rob-seed2 test-rob-random-start test-memport test-accum \
	test-accum-random-start test-fifo test-fifo-random-start test-ram test-ram-macros fp32_add

# Start the longest unit tests first, so that they do not finish last
COV_TESTS = $(COV_UNIT_TESTS) $(COV_TOP_TESTS)

cov_bench_dir = $(COV_BIN)/$(subst /,_,$(basename $(1)))

# In the coverage runs every simulation of a test target runs its bench's Verilator build, on
# the target's own seed and plusargs, and must leave its coverage data
ifneq ($(COV_SIM),)
SIM_RUN = echo "sim: $(2) with coverage, seed $(3), log $(4)/sim.log" && mkdir -p $(4) && \
	rm -f $(4)/coverage.dat && \
	{ if [ -x $(call cov_bench_dir,$(1))/V$(2) ]; then \
	    $(call cov_bench_dir,$(1))/V$(2) +verilator+seed+$(3) \
	      +verilator+coverage+file+$(4)/coverage.dat $(5) 2>&1; \
	  else echo "coverage: no Verilator build of $(1) $(2)"; false; fi; \
	  echo $$? > $(4)/sim.status; } | tee $(4)/sim.log && \
	( exit `cat $(4)/sim.status` ) && \
	{ test -s $(4)/coverage.dat || { echo "coverage: $(4)/coverage.dat missing"; false; }; }
SIM_RUN_RAND = $(call SIM_RUN,$(1),$(2),$(3),$(4),+verilator+rand+reset+2 $(5))
endif

.PHONY: coverage cov-build cov-run

cov_bench_stamp = $(call cov_bench_dir,$(word 1,$(subst :, ,$(1))))/built

# Build one bench; Verilator skips a build whose inputs have not changed
$(COV_BIN)/%/built:
	@bench=`echo "$(COV_BENCHES)" | tr ' ' '\n' | \
		awk -F: -v d="$*" '{ n = $$1; sub(/\.f$$/, "", n); gsub("/", "_", n); if (n == d) print }'`; \
	files=$${bench%%:*}; top=$${bench##*:}; \
	if [ -z "$$bench" ]; then echo "coverage: no bench named $*"; exit 1; fi; \
	echo "coverage: building $$top from $$files"; \
	mkdir -p $(COV_BIN)/$*; start=`date +%s`; \
	if $(VERILATOR) $(COV_FLAGS) -j $(COV_BUILD_JOBS) --top-module $$top \
		-Mdir $(COV_BIN)/$*/obj -o ../V$$top -f $$files > $(COV_BIN)/$*/build.log 2>&1; then \
		echo "coverage: built $$top from $$files in $$((`date +%s` - start)) s"; touch $@; \
	else \
		echo "coverage: $$top from $$files did not build, last lines of $(COV_BIN)/$*/build.log:"; \
		tail -n 20 $(COV_BIN)/$*/build.log | sed 's/^/    /'; exit 1; \
	fi

cov-build:
	@rm -f $(foreach b,$(COV_BENCHES),$(call cov_bench_stamp,$(b)))
	@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) $(foreach b,$(COV_BENCHES),$(call cov_bench_stamp,$(b)))

# Run the tests through the regression's own targets, with the build folder moved aside
cov-run: venv
	@rm -rf $(COV_RUN) && mkdir -p $(COV_RUN)/logs
	@echo "coverage: $(words $(COV_TESTS)) tests, $(TEST_JOBS) at a time"
	-@$(MAKE) --no-print-directory -k -j$(TEST_JOBS) COV_SIM=1 COV_OUT=$(COV_OUT) BUILD=$(COV_RUN) \
		VENV=$(abspath $(VENV)) \
		$(foreach name,$(COV_TESTS),$(COV_RUN)/logs/$(name).status)
	@failed=0; \
	for name in $(COV_TESTS); do \
		if [ "`cat $(COV_RUN)/logs/$$name.status 2>/dev/null`" != 0 ]; then \
			failed=$$((failed + 1)); \
			echo "coverage: $$name failed, last lines of $(COV_RUN)/logs/$$name.log:"; \
			tail -n 15 $(COV_RUN)/logs/$$name.log 2>/dev/null | sed 's/^/    /'; \
		fi; \
	done; \
	[ $$failed -eq 0 ] || { echo "coverage: $$failed tests failed"; exit 1; }

coverage:
	@start=`date +%s`; \
	$(MAKE) --no-print-directory cov-build && $(MAKE) --no-print-directory cov-run || exit 1; \
	data=`find $(COV_RUN) -name coverage.dat | sort`; \
	count=`echo "$$data" | grep -c .`; \
	echo "coverage: merging $$count data files"; \
	[ $$count -ge $(words $(COV_TESTS)) ] || { echo "coverage: fewer data files than tests"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) $$data || exit 1; \
	rm -rf $(COV_OUT)/annotated; \
	$(VERILATOR_COVERAGE) --annotate $(COV_OUT)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null || exit 1; \
	$(PYTHON3) dv/cov/cov_report.py --data $(COV_MERGED) --rtl rtl --exclusions $(COV_EXCLUSIONS) \
		--line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) --out $(COV_REPORT); \
	status=$$?; \
	echo "coverage: report in $(COV_REPORT), annotated sources in $(COV_OUT)/annotated, $$((`date +%s` - start)) s"; \
	exit $$status
