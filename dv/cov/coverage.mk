# Line, branch and cover point coverage under Verilator

COV_OUT        := $(abspath $(BUILD))/cov
COV_BIN        := $(COV_OUT)/bin
COV_RUN        := $(COV_OUT)/run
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

# Testbenches built with coverage, each a file list and its top module, by build
COV_BENCHES_S := \
	dv/top/files.f:tb_ion_top \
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
COV_BENCHES_Q := \
	dv/top/files_q.f:tb_ion_top \
	dv/unit/ctrl/files_q.f:tb_ctrl \
	dv/unit/vermgr/files_q.f:tb_vermgr \
	dv/unit/stream/files_q.f:tb_stream \
	dv/unit/rob/files_q.f:tb_rob \
	dv/unit/accmerge/files_q.f:tb_accmerge \
	dv/unit/accum/files_q.f:tb_accum \
	dv/unit/dequant/files.f:tb_dequant \
	dv/unit/fp32_bf16_mul/files.f:tb_fp32_bf16_mul
COV_BENCHES := $(COV_BENCHES_S) $(COV_BENCHES_Q)

# Top-level tests of build Q that the coverage run leaves out, to shorten it. A
# run without them gave the same figures, misses and cover points as a run with
# them, because every point that they reach is reached by another test too.
COV_SKIP ?= top-q8-rate-q top-errors-q8-q top-order-q8-q top-abort-q8-q top-random-q8-q \
	top-q8-errors-q top-q8-cancel-q top-random-1-q top-q8-format-commit-q top-q8-abort-q \
	top-commit-between-bags-q top-q8-directed-q top-smoke-q

# Every top-level test of the regression that runs the whole block, and the unit tests
COV_TOP_TESTS = $(filter-out top-fp-steps top-ref-model top-bfm top-read-order top-verilator-smoke \
	$(COV_SKIP),$(filter top-%,$(TESTS)))
COV_UNIT_TESTS_S := test-accmerge test-accmerge-random-start test-vermgr test-vermgr-random-start \
	test-ctrl test-ctrl-seed2 test-ctrl-random-start test-stream test-stream-random-start \
	test-rob test-rob-seed2 test-rob-random-start test-memport test-accum \
	test-accum-random-start test-fifo test-fifo-random-start test-ram test-ram-macros fp32_add
COV_UNIT_TESTS_Q := test-accmerge-q test-accmerge-q-random-start test-accum-q \
	test-accum-q-random-start test-rob-q test-rob-q-random-start test-ctrl-q test-vermgr-q \
	test-stream-q test-dequant test-dequant-random-start test-fp32-bf16-mul

# Start the longest unit tests first, so that they do not finish last
COV_TESTS_Q = $(COV_UNIT_TESTS_Q) $(filter $(TESTS_Q),$(COV_TOP_TESTS))
COV_TESTS_S = $(COV_UNIT_TESTS_S) $(filter-out $(TESTS_Q),$(COV_TOP_TESTS))
COV_TESTS = $(COV_UNIT_TESTS_S) $(COV_UNIT_TESTS_Q) $(COV_TOP_TESTS)

cov_bench_dir = $(COV_BIN)/$(subst /,_,$(basename $(1)))

# Build of a file list, s or q, from the bench lists above
cov_build = $(if $(filter $(1):%,$(COV_BENCHES_Q)),q,s)

# In the coverage runs every simulation of a test target runs its bench's Verilator build, on
# the target's own seed and plusargs, and must leave its coverage data, named by its build
ifneq ($(COV_SIM),)
SIM_RUN = echo "sim: $(2) with coverage, seed $(3), log $(4)/sim.log" && mkdir -p $(4) && \
	rm -f $(4)/coverage_*.dat && \
	{ if [ -x $(call cov_bench_dir,$(1))/V$(2) ]; then \
	    $(call cov_bench_dir,$(1))/V$(2) +verilator+seed+$(3) \
	      +verilator+coverage+file+$(4)/coverage_$(call cov_build,$(1)).dat $(5) 2>&1; \
	  else echo "coverage: no Verilator build of $(1) $(2)"; false; fi; \
	  echo $$? > $(4)/sim.status; } | tee $(4)/sim.log && \
	( exit `cat $(4)/sim.status` ) && \
	{ test -s $(4)/coverage_$(call cov_build,$(1)).dat || \
	  { echo "coverage: $(4)/coverage_$(call cov_build,$(1)).dat missing"; false; }; }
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

# Merge and annotate the data of each build on its own, then report both
coverage:
	@start=`date +%s`; \
	$(MAKE) --no-print-directory cov-build && $(MAKE) --no-print-directory cov-run || exit 1; \
	for build in s q; do \
		if [ $$build = s ]; then tests="$(COV_TESTS_S)"; else tests="$(COV_TESTS_Q)"; fi; \
		data=`find $(COV_RUN) -name coverage_$$build.dat | sort`; \
		count=`echo "$$data" | grep -c .`; \
		echo "coverage: build $$build, merging $$count data files of `echo $$tests | wc -w` tests"; \
		[ $$count -ge `echo $$tests | wc -w` ] || { echo "coverage: build $$build has fewer data files than tests"; exit 1; }; \
		$(VERILATOR_COVERAGE) --write $(COV_OUT)/merged_$$build.dat $$data || exit 1; \
		rm -rf $(COV_OUT)/annotated_$$build; \
		$(VERILATOR_COVERAGE) --annotate $(COV_OUT)/annotated_$$build --annotate-min 1 \
			$(COV_OUT)/merged_$$build.dat > /dev/null || exit 1; \
	done; \
	$(PYTHON3) dv/cov/cov_report.py --build S $(COV_OUT)/merged_s.dat rtl/ion_s.f \
		--build Q $(COV_OUT)/merged_q.dat rtl/ion_q.f --rtl rtl --exclusions $(COV_EXCLUSIONS) \
		--line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) --out $(COV_REPORT); \
	status=$$?; \
	echo "coverage: report in $(COV_REPORT), annotated sources in $(COV_OUT)/annotated_s and" \
		"$(COV_OUT)/annotated_q, $$((`date +%s` - start)) s"; \
	exit $$status
