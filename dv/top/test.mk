# Top-level tests

TOP_OUT   := $(abspath $(BUILD))/top
TOP_FILES := dv/top/files.f

TESTS += top-fp-steps top-ref-model top-bfm top-read-order
TESTS += top-smoke top-random-1 top-random-2 top-random-clean top-order top-corners
TESTS += top-reset-outstanding top-reset-mid top-commit-between-bags top-commits
TESTS += top-errors top-abort top-util top-cancel
TESTS += top-ring-ops top-invalid-behind-long top-abort-commit top-desc-err top-write-errs
TESTS += top-reset-ready
TESTS += top-traffic-1 top-traffic-2 top-traffic-139 top-traffic-util
TESTS += top-long-bag-follow top-long-bag-meta-err top-long-bag-meta-cases
TESTS += top-nonfinite top-shapes top-error-kinds top-reg-events
TESTS += top-meta-err-unused top-drain-doorbell top-event-head top-short-reset

# The random tests are sized for the regression. For longer runs, call the simulator with the
# same arguments plus +job_scale=N (N times the jobs), +big_max=ROWS (largest big bag, up to
# 4096), +bag_rows_max=ROWS, +util_jobs=N or +commit_period=CYCLES, and +max_cycles=N.

# Binary32 steps against hand-computed cases
top-fp-steps:
	@echo "top-fp-steps: building the step checks"
	@mkdir -p $(TOP_OUT)
	$(CC) -O2 -std=c11 -Wall -Wextra -o $(TOP_OUT)/ion_fp_check dv/model/ion_fp_check.c dv/model/ion_fp.c
	$(TOP_OUT)/ion_fp_check

# Reference model and testbench components on their own
top-ref-model:
	$(call SIM_RUN,dv/model/ref.f,tb_ion_ref,1,$(TOP_OUT)/ref-model,)

top-bfm:
	$(call SIM_RUN,dv/top/bfm.f,tb_ion_bfm,1,$(TOP_OUT)/bfm,)

# Read order check of the scoreboard on legal and faulty read streams
top-read-order:
	$(call SIM_RUN,dv/top/read_order.f,tb_ion_read_order,1,$(TOP_OUT)/read-order,)

# Tests of the whole block, each from a random start of the design
top-smoke:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,1,$(TOP_OUT)/smoke,+test=smoke +seed=1 +out=$(TOP_OUT)/smoke,ion_top)

top-random-1:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,11,$(TOP_OUT)/random-1,+test=random +seed=11 +out=$(TOP_OUT)/random-1,ion_top)

top-random-2:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,23,$(TOP_OUT)/random-2,+test=random +seed=23 +out=$(TOP_OUT)/random-2,ion_top)

top-random-clean:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,5,$(TOP_OUT)/random-clean,+test=random_clean +seed=5 +out=$(TOP_OUT)/random-clean,ion_top)

top-order:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,3,$(TOP_OUT)/order,+test=order +seed=3 +out=$(TOP_OUT)/order,ion_top)

top-corners:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,7,$(TOP_OUT)/corners,+test=corners +seed=7 +out=$(TOP_OUT)/corners,ion_top)

top-reset-outstanding:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,13,$(TOP_OUT)/reset-outstanding,+test=reset_outstanding +seed=13 +out=$(TOP_OUT)/reset-outstanding,ion_top)

top-reset-mid:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,17,$(TOP_OUT)/reset-mid,+test=reset_mid +seed=17 +out=$(TOP_OUT)/reset-mid,ion_top)

top-commit-between-bags:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,19,$(TOP_OUT)/commit-between-bags,+test=commit_between_bags +seed=19 +out=$(TOP_OUT)/commit-between-bags,ion_top)

top-commits:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,29,$(TOP_OUT)/commits,+test=commits +seed=29 +out=$(TOP_OUT)/commits,ion_top)

top-errors:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,31,$(TOP_OUT)/errors,+test=errors +seed=31 +out=$(TOP_OUT)/errors,ion_top)

top-abort:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,37,$(TOP_OUT)/abort,+test=abort +seed=37 +out=$(TOP_OUT)/abort,ion_top)

# Utilization of 72 jobs, then of the same jobs with a commit every 2,000 cycles
top-util:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,41,$(TOP_OUT)/util,+test=util +seed=41 +out=$(TOP_OUT)/util,ion_top)

top-cancel:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,43,$(TOP_OUT)/cancel,+test=cancel +seed=43 +out=$(TOP_OUT)/cancel,ion_top)

# Pause, drain, abort, reweight, rebase and resize of single rings under traffic
top-ring-ops:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,47,$(TOP_OUT)/ring-ops,+test=ring_ops +seed=47 +out=$(TOP_OUT)/ring-ops,ion_top)

top-invalid-behind-long:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,53,$(TOP_OUT)/invalid-behind-long,+test=invalid_behind_long +seed=53 +out=$(TOP_OUT)/invalid-behind-long,ion_top)

top-abort-commit:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,59,$(TOP_OUT)/abort-commit,+test=abort_commit +seed=59 +out=$(TOP_OUT)/abort-commit,ion_top)

top-desc-err:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,61,$(TOP_OUT)/desc-err,+test=desc_err +seed=61 +out=$(TOP_OUT)/desc-err,ion_top)

top-write-errs:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,67,$(TOP_OUT)/write-errs,+test=write_errs +seed=67 +out=$(TOP_OUT)/write-errs,ion_top)

# RREADY and BREADY in the first cycle after each reset
top-reset-ready:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,71,$(TOP_OUT)/reset-ready,+test=reset_ready +seed=71 +first_cycle_ready +out=$(TOP_OUT)/reset-ready,ion_top)

# Full random traffic on eight rings with commits, ring changes and errors at random times.
# For a longer run, pass TRAFFIC_ARGS="+traffic_cycles=N +max_cycles=M" with M well above N.
TRAFFIC_ARGS ?=

top-traffic-1:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,73,$(TOP_OUT)/traffic-1,+test=traffic +seed=73 +out=$(TOP_OUT)/traffic-1 $(TRAFFIC_ARGS),ion_top)

top-traffic-2:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,79,$(TOP_OUT)/traffic-2,+test=traffic +seed=79 +out=$(TOP_OUT)/traffic-2 $(TRAFFIC_ARGS),ion_top)

# Row data share of rings 0 to 6 beside a stream of small jobs on ring 7, left alone, then paused,
# drained, rebased and resized over and over
top-traffic-util:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,83,$(TOP_OUT)/traffic-util,+test=traffic_util +seed=83 +out=$(TOP_OUT)/traffic-util,ion_top)

# Short bags after bags of more than 4,096 rows
top-long-bag-follow:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,97,$(TOP_OUT)/long-bag-follow,+test=long_bag_follow +seed=97 +out=$(TOP_OUT)/long-bag-follow,ion_top)

top-traffic-139:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,139,$(TOP_OUT)/traffic-139,+test=traffic +seed=139 +out=$(TOP_OUT)/traffic-139 $(TRAFFIC_ARGS),ion_top)

# Index read errors inside bags of more than 4,096 rows
top-long-bag-meta-err:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,89,$(TOP_OUT)/long-bag-meta-err,+test=long_bag_meta_err +seed=89 +out=$(TOP_OUT)/long-bag-meta-err,ion_top)

# Metadata read errors after, across and among the weights of bags of more than 4,096 rows
top-long-bag-meta-cases:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,101,$(TOP_OUT)/long-bag-meta-cases,+test=long_bag_meta_cases +seed=101 +out=$(TOP_OUT)/long-bag-meta-cases,ion_top)

# Non-finite inputs, overflow and bfloat16 ties in every mode and format
top-nonfinite:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,73,$(TOP_OUT)/nonfinite,+test=nonfinite +seed=73 +out=$(TOP_OUT)/nonfinite,ion_top)

# Every bag size class on tables of 64 to 256 dimensions
top-shapes:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,79,$(TOP_OUT)/shapes,+test=shapes +seed=79 +out=$(TOP_OUT)/shapes,ion_top)

# SLVERR and DECERR on every kind of read and write
top-error-kinds:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,83,$(TOP_OUT)/error-kinds,+test=error_kinds +seed=83 +out=$(TOP_OUT)/error-kinds,ion_top)

# Refused register writes, a commit waiting for event queue room and an empty pop
top-reg-events:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,89,$(TOP_OUT)/reg-events,+test=reg_events +seed=89 +out=$(TOP_OUT)/reg-events,ion_top)

# Failed index and weight beats that no bag uses, after bad offsets and past the last bag
top-meta-err-unused:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,103,$(TOP_OUT)/meta-err-unused,+test=meta_err_unused +seed=103 +out=$(TOP_OUT)/meta-err-unused,ion_top)

# Doorbells written during and after a drain, and during an abort of an idle ring
top-drain-doorbell:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,107,$(TOP_OUT)/drain-doorbell,+test=drain_doorbell +seed=107 +out=$(TOP_OUT)/drain-doorbell,ion_top)

# EVENT_HEAD with the event queue empty: in the first cycle after reset, after the last pop, after
# a pop of the empty queue and after a reset with events queued
top-event-head:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,223,$(TOP_OUT)/event-head,+test=event_head +seed=223 +out=$(TOP_OUT)/event-head,ion_top)

# Resets of one, two and three cycles, falling with an edge and between edges, while weighted-sum
# jobs stream rows, each followed by checked jobs. To run the resets of one length alone, call the
# simulator with the same arguments plus +reset_cycles=N.
top-short-reset:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,227,$(TOP_OUT)/short-reset,+test=short_reset +seed=227 +out=$(TOP_OUT)/short-reset,ion_top)

# The same testbench built and run by Verilator, where coverage is measured
TOP_VLT := $(TOP_OUT)/verilator
TESTS += top-verilator-smoke

top-verilator-smoke:
	@echo "top-verilator-smoke: building the testbench with Verilator"
	@mkdir -p $(TOP_VLT)
	$(VERILATOR) --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
		--top-module tb_ion_top -Mdir $(TOP_VLT)/obj -o tb -f $(TOP_FILES) > $(TOP_VLT)/build.log 2>&1 \
		|| { tail -n 20 $(TOP_VLT)/build.log; exit 1; }
	$(TOP_VLT)/obj/tb +test=smoke +seed=5 +out=$(TOP_VLT) +verilator+seed+5

# Build Q
# The same testbench on the build Q top. Tests named *-q8-q run on Q8 tables, or on a mix of
# Q8 and bfloat16 tables where +q8_pct gives the share of Q8 tables; the other -q tests run the
# bfloat16 tests of build S on build Q.
TOP_FILES_Q := dv/top/files_q.f

TESTS_Q := top-smoke-q top-random-1-q top-corners-q top-errors-q top-commit-between-bags-q
TESTS_Q += top-format-regs-q top-bq3-q top-q8-dims-q top-q8-mixed-q top-q8-format-commit-q
TESTS_Q += top-q8-split-q top-q8-errors-q top-q8-abort-q top-q8-directed-q top-q8-cancel-q
TESTS_Q += top-q8-rate-q top-random-q8-q top-order-q8-q top-errors-q8-q top-abort-q8-q
TESTS_Q += top-commits-q8-q top-reset-outstanding-q8-q top-traffic-q8-q top-rebase-cpl-q
TESTS_Q += top-event-head-q top-short-reset-q8-q
TESTS_Q += top-util-q top-traffic-util-q
TESTS += top-format-regs top-bq3 top-rebase-cpl $(TESTS_Q)

# Dumps of the build Q tests, and of the build S tests added with them, for the replay
TOP_DUMP_RUNS_Q := smoke-q:smoke random-1-q:random corners-q:corners errors-q:errors \
	commit-between-bags-q:commit_between_bags format-regs-q:format_regs bq3-q:bq3 \
	q8-dims-q:q8_dims q8-mixed-q:q8_mixed q8-format-commit-q:q8_format_commit q8-split-q:q8_split \
	q8-errors-q:q8_errors q8-abort-q:q8_abort q8-directed-q:q8_directed q8-cancel-q:q8_cancel \
	q8-rate-q:q8_rate random-q8-q:random order-q8-q:order errors-q8-q:errors abort-q8-q:abort \
	commits-q8-q:commits reset-outstanding-q8-q:reset_outstanding traffic-q8-q:traffic \
	rebase-cpl-q:rebase_cpl util-q:util traffic-util-q:traffic_util
TOP_DUMP_RUNS_Q += event-head-q:event_head short-reset-q8-q:short_reset
TOP_DUMP_RUNS_S_Q := format-regs:format_regs bq3:bq3 rebase-cpl:rebase_cpl

# Format bit, capability bit and stride rules; in build S every Q8 staging write is refused
top-format-regs:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,109,$(TOP_OUT)/format-regs,+test=format_regs +seed=109 +out=$(TOP_OUT)/format-regs,ion_top)

top-format-regs-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,109,$(TOP_OUT)/format-regs-q,+test=format_regs +seed=109 +out=$(TOP_OUT)/format-regs-q,ion_top)

# A 9-row bag at D = 64 whose rows 1 to 7 are out of range, which reaches the hazard wait
top-bq3:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,113,$(TOP_OUT)/bq3,+test=bq3 +seed=113 +out=$(TOP_OUT)/bq3,ion_top)

top-bq3-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,113,$(TOP_OUT)/bq3-q,+test=bq3 +seed=113 +out=$(TOP_OUT)/bq3-q,ion_top)

# Rebase and resize writes to a disabled ring with a completion write outstanding, then an
# accepted rebase that overtakes a read of the ring's completion index
top-rebase-cpl:
	$(call SIM_RUN_RAND,$(TOP_FILES),tb_ion_top,211,$(TOP_OUT)/rebase-cpl,+test=rebase_cpl +seed=211 +out=$(TOP_OUT)/rebase-cpl,ion_top)

top-rebase-cpl-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,211,$(TOP_OUT)/rebase-cpl-q,+test=rebase_cpl +seed=211 +out=$(TOP_OUT)/rebase-cpl-q,ion_top)

# Bfloat16 tests of build S on build Q
top-smoke-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,1,$(TOP_OUT)/smoke-q,+test=smoke +seed=1 +out=$(TOP_OUT)/smoke-q,ion_top)

top-random-1-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,11,$(TOP_OUT)/random-1-q,+test=random +seed=11 +out=$(TOP_OUT)/random-1-q,ion_top)

top-corners-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,7,$(TOP_OUT)/corners-q,+test=corners +seed=7 +out=$(TOP_OUT)/corners-q,ion_top)

top-errors-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,31,$(TOP_OUT)/errors-q,+test=errors +seed=31 +out=$(TOP_OUT)/errors-q,ion_top)

top-commit-between-bags-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,19,$(TOP_OUT)/commit-between-bags-q,+test=commit_between_bags +seed=19 +out=$(TOP_OUT)/commit-between-bags-q,ion_top)

# Utilization and commit cost, and the other rings' share beside ring 7's changes, on the
# stimulus, seeds and limits of top-util and top-traffic-util
top-util-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,41,$(TOP_OUT)/util-q,+test=util +seed=41 +out=$(TOP_OUT)/util-q,ion_top)

top-traffic-util-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,83,$(TOP_OUT)/traffic-util-q,+test=traffic_util +seed=83 +out=$(TOP_OUT)/traffic-util-q,ion_top)

# Q8 tables of every dimension from 64 to 256, in every mode and output format
top-q8-dims-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,127,$(TOP_OUT)/q8-dims-q,+test=q8_dims +seed=127 +out=$(TOP_OUT)/q8-dims-q,ion_top)

# Bfloat16 and Q8 jobs back to back on one ring and across rings
top-q8-mixed-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,131,$(TOP_OUT)/q8-mixed-q,+test=q8_mixed +seed=131 +out=$(TOP_OUT)/q8-mixed-q,ion_top)

# Commits that turn a table from bfloat16 to Q8 and back, between jobs and between bags
top-q8-format-commit-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,137,$(TOP_OUT)/q8-format-commit-q,+test=q8_format_commit +seed=137 +out=$(TOP_OUT)/q8-format-commit-q,ion_top)

# Q8 rows split at 4 KB, returned out of order, with SLVERR or DECERR on either part
top-q8-split-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,139,$(TOP_OUT)/q8-split-q,+test=q8_split +seed=139 +out=$(TOP_OUT)/q8-split-q,ion_top)

# Bad indices, empty bags, bags of more than 4,096 rows and read errors on Q8 tables
top-q8-errors-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,149,$(TOP_OUT)/q8-errors-q,+test=q8_errors +seed=149 +out=$(TOP_OUT)/q8-errors-q,ion_top)

# Aborts of a ring streaming Q8 rows, three of them between the two reads of a split row
top-q8-abort-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,151,$(TOP_OUT)/q8-abort-q,+test=q8_abort +seed=151 +out=$(TOP_OUT)/q8-abort-q,ion_top)

# Directed Q8 rows: the weighted pair of the build Q review and cases like it
top-q8-directed-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,157,$(TOP_OUT)/q8-directed-q,+test=q8_directed +seed=157 +out=$(TOP_OUT)/q8-directed-q,ion_top)

# Q8 bags built to cancel, for the error bound
top-q8-cancel-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,163,$(TOP_OUT)/q8-cancel-q,+test=q8_cancel +seed=163 +out=$(TOP_OUT)/q8-cancel-q,ion_top)

# Share of cycles in which the accumulator takes a group, Q8 tables of 64, 80, 128 and 256
# dimensions; the test fails where a share is below 85%
top-q8-rate-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,167,$(TOP_OUT)/q8-rate-q,+test=q8_rate +seed=167 +out=$(TOP_OUT)/q8-rate-q,ion_top)

# Tests of build S on a mix of Q8 and bfloat16 tables
top-random-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,173,$(TOP_OUT)/random-q8-q,+test=random +seed=173 +q8_pct=50 +out=$(TOP_OUT)/random-q8-q,ion_top)

top-order-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,179,$(TOP_OUT)/order-q8-q,+test=order +seed=179 +q8_pct=60 +out=$(TOP_OUT)/order-q8-q,ion_top)

top-errors-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,181,$(TOP_OUT)/errors-q8-q,+test=errors +seed=181 +q8_pct=100 +out=$(TOP_OUT)/errors-q8-q,ion_top)

top-abort-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,191,$(TOP_OUT)/abort-q8-q,+test=abort +seed=191 +q8_pct=100 +out=$(TOP_OUT)/abort-q8-q,ion_top)

top-commits-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,193,$(TOP_OUT)/commits-q8-q,+test=commits +seed=193 +q8_pct=50 +out=$(TOP_OUT)/commits-q8-q,ion_top)

# Reset with 128 Q8 row reads outstanding
top-reset-outstanding-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,197,$(TOP_OUT)/reset-outstanding-q8-q,+test=reset_outstanding +seed=197 +q8_pct=100 +out=$(TOP_OUT)/reset-outstanding-q8-q,ion_top)

# Random traffic with commits that may change a table's format, ring changes and errors
top-traffic-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,199,$(TOP_OUT)/traffic-q8-q,+test=traffic +seed=199 +q8_pct=50 +out=$(TOP_OUT)/traffic-q8-q $(TRAFFIC_ARGS),ion_top)

# EVENT_HEAD with the event queue empty, as top-event-head
top-event-head-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,223,$(TOP_OUT)/event-head-q,+test=event_head +seed=223 +out=$(TOP_OUT)/event-head-q,ion_top)

# Resets of one to three cycles while weighted-sum jobs stream bfloat16 rows through the accumulator
# lanes and Q8 rows through the dequantizer too, in turn; the test picks the formats itself
top-short-reset-q8-q:
	$(call SIM_RUN_RAND,$(TOP_FILES_Q),tb_ion_top,229,$(TOP_OUT)/short-reset-q8-q,+test=short_reset +seed=229 +out=$(TOP_OUT)/short-reset-q8-q,ion_top)
