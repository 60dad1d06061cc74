# =============================================================================
# model_murphi.mk : Murphi models of the texel cache protocol
# =============================================================================
MURPHI_BUILD := $(BUILD)/murphi
MURPHI_RUN   := dv/murphi/run_model.sh
MURPHI_MSG   := dv/murphi/vgm_cache_msg.m
MURPHI_PIPE  := dv/murphi/vgm_cache_pipe.m

.PHONY: model model-cex

model:
	@status=0; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) || status=1; \
	exit $$status

# Each rejected design choice must still give its counterexample
model-cex:
	@status=0; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error SCRUB_WAIT=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error PROBE_BEFORE_MARK=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error SLOT_FREE_AT_WRITE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error PIN_SKIP_WHERE_LEFT=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error EXCLUDE_OWN_WAYS=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error PROBE_SKIPS_DEMAND_WAYS=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error OWN_AFTER_PROBE_LINES=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error WQ_FORWARD=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error WRITE_BEHIND_QUEUE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error PIN_SKIP_WHERE_LEFT=false || status=1; \
	exit $$status
