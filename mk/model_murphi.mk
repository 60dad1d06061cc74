# =============================================================================
# model_murphi.mk : Murphi models of the texel cache protocol
# =============================================================================
MURPHI_BUILD := $(BUILD)/murphi
MURPHI_RUN   := dv/murphi/run_model.sh
MURPHI_MSG   := dv/murphi/vgm_cache_msg.m
MURPHI_PIPE  := dv/murphi/vgm_cache_pipe.m

# Pipeline model sizes
PIPE_PORTS := skip-cover="a way pinned and the other hit by a waiting pair" \
              skip-cover="due table full with a line at its mark"
PIPE_PINS  := FLIP_PROBES=true DUE_DEPTH=1 QUEUE_DEPTH=1 \
              skip-cover="two due lines of one way" \
              skip-cover="write queue holds a line of a way that the queue names"

.PHONY: model model-cex

model:
	@status=0; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) $(PIPE_PORTS) || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) $(PIPE_PINS) || status=1; \
	exit $$status

# Each rejected design choice must still give its counterexample
model-cex:
	@status=0; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error SCRUB_WAIT=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error HEAD_WAITS_FOR_DUE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error SLOT_FREE_AT_WRITE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error PIN_SKIP_WHERE_LEFT=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) EXCLUDE_OWN_WAYS=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) PROBE_SKIPS_PAIR_WAYS=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) MARK_BEHIND_PUSH=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) PROBE_REREADS_ROW=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) HEAD_WAITS_FOR_DUE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) OWN_AFTER_DUE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) DUE_IN_ORDER=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PINS) DUE_FULL_STOP=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) WQ_FORWARD=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PORTS) WRITE_BEHIND_QUEUE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error $(PIPE_PINS) PIN_SKIP_WHERE_LEFT=false || status=1; \
	exit $$status
