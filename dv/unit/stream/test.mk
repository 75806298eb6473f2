# Index streamer tests

TESTS += test-stream test-stream-random-start

test-stream:
	$(call SIM_RUN,dv/unit/stream/files.f,tb_stream,1,$(BUILD)/test-stream,)

test-stream-random-start:
	$(call SIM_RUN_RAND,dv/unit/stream/files.f,tb_stream,2,$(BUILD)/test-stream-random-start,,ion_stream)
