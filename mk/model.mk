# =============================================================================
# model.mk : transaction-level reference model and its self-tests
# =============================================================================
MODEL_DIR        := dv/model
MODEL_BUILD      := $(BUILD)/model
MODEL_CXX        ?= g++
MODEL_CXXFLAGS   := -O2 -std=c++17 -Wall -Wextra -I$(MODEL_DIR) -I$(MODEL_DIR)/tests

# Library sources for other testbenches, test mains live in dv/model/tests
MODEL_SRCS       := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_HDRS       := $(wildcard $(MODEL_DIR)/*.h)
MODEL_OBJS       := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB        := $(MODEL_BUILD)/libvgm_model.a
MODEL_TEST_SRCS  := $(wildcard $(MODEL_DIR)/tests/model_*_test.cpp)
MODEL_TEST_BINS  := $(patsubst $(MODEL_DIR)/tests/%.cpp,$(MODEL_BUILD)/%,$(MODEL_TEST_SRCS))
MODEL_CONTENT    := dv/tests/cases/model_content.txt

TEST_TARGETS     += test-model

.PHONY: model-lib model-selftest test-model

model-lib: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/model_%_test: $(MODEL_DIR)/tests/model_%_test.cpp $(MODEL_LIB) $(wildcard $(MODEL_DIR)/tests/*.h)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

# Each test prints PASS or FAIL lines and exits non-zero on any failure
test-model: $(MODEL_TEST_BINS)
	@status=0; for test in $(MODEL_TEST_BINS); do \
	  echo "== $$test"; \
	  $$test --cases $(MODEL_CONTENT) --work $(MODEL_BUILD)/content || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL test-model"; exit 1; fi; \
	echo "PASS test-model"

model-selftest: test-model

# -----------------------------------------------------------------------------
# Texel cache fill model on the full-size scenario, outside CI
# -----------------------------------------------------------------------------
FILL_MODEL_BIN  := $(MODEL_BUILD)/cache_fill_model
FILL_MODEL_CASE := dv/tests/cases/top_perf.txt
FILL_MODEL_ARGS ?=

.PHONY: perf-model

$(FILL_MODEL_BIN): $(MODEL_DIR)/tests/cache_fill_model.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

# Prints the fill table and writes every line's figures to a CSV file
perf-model: $(FILL_MODEL_BIN)
	$(FILL_MODEL_BIN) --case $(FILL_MODEL_CASE) --csv $(MODEL_BUILD)/cache_fill_model.csv $(FILL_MODEL_ARGS)
