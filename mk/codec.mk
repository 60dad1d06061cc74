# =============================================================================
# codec.mk : codec stream PSNR tool and its check
# =============================================================================
CODEC_BUILD  := $(BUILD)/model
CODEC_TOOL   := $(CODEC_BUILD)/vgm_codec_psnr
CODEC_WORK   := $(CODEC_BUILD)/codec_stream
CODEC_CASES  := dv/tests/cases/codec_set.txt
CODEC_ITEM   := $(shell grep -v '^\s*\(\#\|$$\)' $(CODEC_CASES) | head -n 1 | cut -d' ' -f1)

TEST_TARGETS += test-codec

.PHONY: codec-tool test-codec

codec-tool: $(CODEC_TOOL)

# The model library and its flags come from model.mk, read after this file
$(CODEC_TOOL): dv/model/tests/codec_psnr.cpp $(CODEC_BUILD)/libvgm_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(CODEC_BUILD)/libvgm_model.a -o $@

# The tool decodes a stream that the model encoder wrote and must report the
# figure the model measured on it.
test-codec: $(CODEC_TOOL) $(CODEC_BUILD)/model_codec_test
	@mkdir -p $(CODEC_WORK)
	@$(CODEC_BUILD)/model_codec_test --cases $(CODEC_CASES) --work $(CODEC_WORK) --stream-only | grep -E '^(PASS|FAIL)'
	@got="$$($(CODEC_TOOL) --stream $(CODEC_WORK)/$(CODEC_ITEM)_256x256_8bpp.chunks --width 256 --height 256 --bpp 8 \
	  --cases $(CODEC_CASES) --item $(CODEC_ITEM) --work $(CODEC_WORK))"; status=$$?; \
	  echo "$$got"; \
	  if [ $$status -eq 0 ] && [ "$$got" = "$$(cat $(CODEC_WORK)/$(CODEC_ITEM)_256x256_8bpp.expected)" ]; then \
	    echo "PASS test-codec"; else echo "FAIL test-codec"; exit 1; fi
