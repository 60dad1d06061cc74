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
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error VICTIM_AFTER_MOVE=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error TAKE_INTERLOCK=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_MSG) $(MURPHI_BUILD) expect-error FLIP_CLEARS_PENDING=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error EXCLUDE_OWN_WAYS=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error ALLOCS_PER_CYCLE=2 \
	  SECOND_EXCLUDES_FIRST=false || status=1; \
	$(MURPHI_RUN) $(MURPHI_PIPE) $(MURPHI_BUILD) expect-error PIN_FALLBACK=false || status=1; \
	exit $$status
