# PQ reader and memory port tests

TESTS += test-pq-reader test-pq-reader-seed2 test-pq-reader-random-start

test-pq-reader:
	$(call SIM_RUN,dv/unit/pq_reader/files.f,tb_pq_reader,1,$(BUILD)/test-pq-reader,)

test-pq-reader-seed2:
	$(call SIM_RUN,dv/unit/pq_reader/files.f,tb_pq_reader,2,$(BUILD)/test-pq-reader-seed2,)

test-pq-reader-random-start:
	$(call SIM_RUN_RAND,dv/unit/pq_reader/files.f,tb_pq_reader,3,$(BUILD)/test-pq-reader-random-start,,ion_pq_reader)
