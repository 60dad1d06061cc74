# =============================================================================
# codec.mk : codec stream PSNR tool and its check
# =============================================================================
# The tool and its check build in their own directory, so that test-codec and
# test-model can run in parallel without writing the same objects.
CODEC_BUILD    := $(BUILD)/codec
CODEC_CXX      ?= g++
CODEC_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -Idv/model -Idv/model/tests
CODEC_SRCS     := $(wildcard dv/model/*.cpp)
CODEC_OBJS     := $(patsubst dv/model/%.cpp,$(CODEC_BUILD)/%.o,$(CODEC_SRCS))
CODEC_TOOL     := $(CODEC_BUILD)/vgm_codec_psnr
CODEC_TEST     := $(CODEC_BUILD)/model_codec_test
CODEC_WORK     := $(CODEC_BUILD)/stream
CODEC_CASES    := dv/tests/cases/codec_set.txt
CODEC_ITEM     := $(shell grep -v '^\s*\(\#\|$$\)' $(CODEC_CASES) | head -n 1 | cut -d' ' -f1)
CODEC_STREAM   := $(CODEC_WORK)/$(CODEC_ITEM)_256x256_8bpp

TEST_TARGETS   += test-codec

.PHONY: codec-tool test-codec

codec-tool: $(CODEC_TOOL)

$(CODEC_BUILD)/%.o: dv/model/%.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CODEC_CXX) $(CODEC_CXXFLAGS) -c $< -o $@

$(CODEC_TOOL): dv/model/tests/codec_psnr.cpp $(CODEC_OBJS)
	$(CODEC_CXX) $(CODEC_CXXFLAGS) $^ -o $@

$(CODEC_TEST): dv/model/tests/model_codec_test.cpp $(CODEC_OBJS) $(wildcard dv/model/tests/*.h)
	$(CODEC_CXX) $(CODEC_CXXFLAGS) $< $(CODEC_OBJS) -o $@

# The tool decodes a stream that the model encoder wrote and must report the
# figure the model measured on it.
test-codec: $(CODEC_TOOL) $(CODEC_TEST)
	@mkdir -p $(CODEC_WORK)
	@set -o pipefail; $(CODEC_TEST) --cases $(CODEC_CASES) --work $(CODEC_WORK) --stream-only | grep -E '^(PASS|FAIL)'
	@got="$$($(CODEC_TOOL) --stream $(CODEC_STREAM).chunks --width 256 --height 256 --bpp 8 \
	  --cases $(CODEC_CASES) --item $(CODEC_ITEM) --work $(CODEC_WORK))"; status=$$?; \
	  echo "$$got"; \
	  if [ $$status -eq 0 ] && [ "$$got" = "$$(cat $(CODEC_STREAM).expected)" ]; then \
	    echo "PASS test-codec"; else echo "FAIL test-codec"; exit 1; fi
