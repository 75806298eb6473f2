# Index streamer tests

TESTS += test-stream test-stream-random-start test-stream-q

test-stream:
	$(call SIM_RUN,dv/unit/stream/files.f,tb_stream,1,$(BUILD)/test-stream,)

test-stream-random-start:
	$(call SIM_RUN_RAND,dv/unit/stream/files.f,tb_stream,2,$(BUILD)/test-stream-random-start,,ion_stream)

test-stream-q:
	$(call SIM_RUN,dv/unit/stream/files_q.f,tb_stream,3,$(BUILD)/test-stream-q,)
