# PQ top-k unit tests

TESTS += test-pq-topk test-pq-topk-random-start

test-pq-topk:
	$(call SIM_RUN,dv/unit/pq_topk/files.f,tb_pq_topk,1,$(BUILD)/test-pq-topk,)

test-pq-topk-random-start:
	$(call SIM_RUN_RAND,dv/unit/pq_topk/files.f,tb_pq_topk,6,$(BUILD)/test-pq-topk-random-start,+quick,ion_pq_topk)
