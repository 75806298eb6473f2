# Protocol models
#
# These targets run outside CI. When rumur is missing they install it with
# apt-get, which needs root.

BUILD ?= build
CC ?= cc
MODEL_BUILD := $(BUILD)/model
MODEL_NAMES := versions rob rob_q
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT := 300

# Rule switches whose faulty setting must give a counterexample
MODEL_FAULTS := versions:FREE_ON_COMMIT versions:HOST_SKIPS_LIVE_GENERATION \
	versions:DROP_KEEPS_RESERVED_ROOM versions:COMMIT_APART_FROM_DROP \
	rob:MEMORY_RESET rob_q:SECOND_PART_ISSUED rob_q:OWN_PART_ERROR \
	rob_q:BOTH_PARTS_ISSUED rob_q:ROW_FREES_TOGETHER

.PHONY: model model-faults model-tool

model-tool:
	@command -v rumur >/dev/null 2>&1 || { \
		echo "model: rumur not found, installing it with apt-get"; \
		apt-get update && apt-get install -y rumur; }

$(MODEL_BUILD)/%.c: model/%.m | model-tool
	@mkdir -p $(@D)
	@echo "model: generating $@"
	rumur --quiet --output $@ $<

$(MODEL_BUILD)/%_check: $(MODEL_BUILD)/%.c
	@echo "model: compiling $@"
	$(CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# Check every model, failing on any error, deadlock or time-out
model: $(MODEL_NAMES:%=$(MODEL_BUILD)/%_check)
	@passed=0; failed=0; \
	for name in $(MODEL_NAMES); do \
		log=$(MODEL_BUILD)/$$name.log; \
		echo "model: checking $$name"; \
		start=`date +%s`; \
		timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$${name}_check > $$log 2>&1; \
		status=$$?; \
		seconds=$$((`date +%s` - start)); \
		states=`grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' $$log | \
			sed -e 's/^[[:space:]]*//' -e 's/ in [0-9]*s\.$$//'`; \
		if [ $$status -eq 0 ] && grep -q 'No error found' $$log; then \
			passed=$$((passed + 1)); \
			echo "model: $$name passed, $$states, $$seconds s"; \
		else \
			failed=$$((failed + 1)); \
			if [ $$status -eq 124 ]; then \
				echo "model: $$name failed, timed out after $(MODEL_TIMEOUT) s"; \
			else \
				echo "model: $$name failed (exit $$status), see $$log"; \
				grep -A 2 'error trace for the error' $$log | tail -n 1; \
			fi; \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Rebuild each counterexample from its rule switch set to 0
model-faults: | model-tool
	@mkdir -p $(MODEL_BUILD)/faults
	@passed=0; failed=0; \
	for fault in $(MODEL_FAULTS); do \
		name=$${fault%%:*}; switch=$${fault#*:}; \
		base=$(MODEL_BUILD)/faults/$${name}_$$switch; \
		case $$switch in \
		FREE_ON_COMMIT) expect='a held version is never retired' ;; \
		HOST_SKIPS_LIVE_GENERATION) expect='does not name exactly one retired version' ;; \
		DROP_KEEPS_RESERVED_ROOM) expect='queue and reservations fit' ;; \
		COMMIT_APART_FROM_DROP) expect='deadlock' ;; \
		MEMORY_RESET) expect='R beat for a tag that is not outstanding' ;; \
		SECOND_PART_ISSUED) expect='released before its second read was issued' ;; \
		OWN_PART_ERROR) expect='error flag is not that of its own read' ;; \
		BOTH_PARTS_ISSUED) expect='deadlock' ;; \
		ROW_FREES_TOGETHER) expect='buffer slot reserved twice' ;; \
		*) expect='no expectation' ;; \
		esac; \
		echo "model-faults: $$name with $$switch = 0"; \
		sed "s/^  $$switch: 1;/  $$switch: 0;/" model/$$name.m > $$base.m; \
		if ! grep -q "^  $$switch: 0;" $$base.m || \
		   ! rumur --quiet --threads 1 --output $$base.c $$base.m || \
		   ! $(CC) $(MODEL_CFLAGS) -o $$base $$base.c -lpthread; then \
			failed=$$((failed + 1)); \
			echo "model-faults: $$name $$switch failed, variant did not build"; \
			continue; \
		fi; \
		timeout $(MODEL_TIMEOUT) $$base > $$base.log 2>&1; \
		status=$$?; \
		if [ $$status -eq 1 ] && grep -A 2 'error trace for the error' $$base.log | \
				grep -q "$$expect"; then \
			passed=$$((passed + 1)); \
			echo "model-faults: $$name $$switch passed, found: $$expect"; \
			grep -E '^Rule ' $$base.log | sed 's/^/    /'; \
		else \
			failed=$$((failed + 1)); \
			echo "model-faults: $$name $$switch failed (exit $$status), see $$base.log"; \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
