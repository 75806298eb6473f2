# Formal proofs

# Each proof is one task of one .sby file, named <file>-<task>; a file
# without tasks is named by itself
FORMAL_PROOFS ?= \
	ion_fifo-depth4 ion_fifo-depth3 \
	ion_rob-order ion_rob-data ion_rob-return ion_rob-tags ion_rob-progress \
	ion_rob_q-stream ion_rob_q-slots ion_rob_q-order ion_rob_q-data ion_rob_q-progress ion_rob_q-reach \
	ion_vermgr-hold ion_vermgr-events ion_vermgr-commit ion_vermgr-queue \
	ion_ctrl_fetch-progress ion_ctrl_fetch-once ion_ctrl_admit \
	ion_memport-page ion_memport-completion \
	ion_pq_topk_list-cells4 ion_pq_topk_list-cells8 ion_pq_topk_list-reach \
	ion_pq_topk-order ion_pq_topk-filter ion_pq_topk-reach \
	ion_pq_reader_release-order ion_pq_reader_release-data ion_pq_reader_release-reserve \
	ion_pq_reader_release-progress ion_pq_reader_release-reach

# The induction of the read tracker's return rules takes about 5 minutes, so it
# runs only on request:
#   make formal FORMAL_PROOFS=ion_rob-return_induction FORMAL_TIMEOUT=600
FORMAL_DIR     := $(BUILD)/formal
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 240

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time, $(FORMAL_TIMEOUT) s each"
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) \
		$(foreach proof,$(FORMAL_PROOFS),$(FORMAL_DIR)/$(proof).result)
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
		if [ "`cat $(FORMAL_DIR)/$$proof.result 2>/dev/null`" = PASS ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
			echo "formal: $$proof failed, last lines of $(FORMAL_DIR)/$$proof.log:"; \
			tail -n 8 $(FORMAL_DIR)/$$proof.log 2>/dev/null | sed 's/^/    /'; \
		fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Run one proof and write PASS only where sby exits 0 and its status file says PASS
$(FORMAL_DIR)/%.result:
	@file=`echo $* | cut -d- -f1`; task=`echo $* | cut -s -d- -f2`; \
	start=`date +%s`; \
	dir=$(FORMAL_DIR)/$$file$${task:+_$$task}; \
	( cd dv/formal && timeout $(FORMAL_TIMEOUT) \
		sby -f -d $(abspath $(FORMAL_DIR))/$$file$${task:+_$$task} $$file.sby $$task ) \
		> $(FORMAL_DIR)/$*.log 2>&1; \
	code=$$?; \
	status=`cut -d' ' -f1 $$dir/status 2>/dev/null`; \
	if [ $$code -eq 0 ] && [ "$$status" = PASS ]; then result=PASS; \
	elif [ $$code -eq 124 ]; then result=TIMEOUT; \
	else result=$${status:-ERROR}; fi; \
	echo $$result > $@; \
	echo "formal: $* $$result in $$((`date +%s` - start)) s"
