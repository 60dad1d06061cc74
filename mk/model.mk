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
# Warp accuracy against the double-precision model at full size, outside CI
# -----------------------------------------------------------------------------
WARP_ACCURACY_BIN   := $(MODEL_BUILD)/warp_accuracy
WARP_ACCURACY_CASES := dv/tests/cases/warp_content.txt
WARP_ACCURACY_ARGS  ?=

.PHONY: test-model-warp

$(WARP_ACCURACY_BIN): $(MODEL_DIR)/tests/warp_accuracy.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -pthread $< $(MODEL_LIB) -o $@

# Prints the figures per content item and exits non-zero on a miss, one
# content item per job
test-model-warp: $(WARP_ACCURACY_BIN)
	$(WARP_ACCURACY_BIN) --cases $(WARP_ACCURACY_CASES) --work $(MODEL_BUILD)/warp-content --jobs $(JOBS) \
	  $(WARP_ACCURACY_ARGS)

# -----------------------------------------------------------------------------
# Texel cache fill model on the full-size scenario, outside CI
# -----------------------------------------------------------------------------
FILL_MODEL_BIN    := $(MODEL_BUILD)/cache_fill_model
FILL_MODEL_DIR    := $(MODEL_BUILD)/perf-model
FILL_MODEL_CASE   ?= perf perf_rot0
FILL_MODEL_ARGS   ?=
FILL_CASES_DIR    := dv/tests/cases
FILL_CASE_FILE     = $(FILL_CASES_DIR)/top_$(1).txt

# The other targets model the 20-degree case
FILL_BASE_CASE    := $(call FILL_CASE_FILE,perf)

# Bands in which the unrotated full-size run missed its lines
FILL_BAND_GROUPS  := 7-14,121-127

.PHONY: perf-model fill-model-always

$(FILL_MODEL_BIN): $(MODEL_DIR)/tests/cache_fill_model.cpp $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

fill-model-always:

# One run per case (FILL_MODEL_CASE names top_<case>.txt, as PERF_CASE does),
# every line's and band's figures in CSV files beside the printed tables
$(FILL_MODEL_DIR)/%.txt: $(FILL_MODEL_BIN) $(call FILL_CASE_FILE,%) fill-model-always
	@mkdir -p $(dir $@)
	$(FILL_MODEL_BIN) --case $(call FILL_CASE_FILE,$*) --csv $(FILL_MODEL_DIR)/$*.csv \
	  --band-csv $(FILL_MODEL_DIR)/$*_bands.csv --band-groups $(FILL_BAND_GROUPS) $(FILL_MODEL_ARGS) > $@.part; \
	  status=$$?; mv $@.part $@; [ $$status -eq 0 ] || tail -n 5 $@; exit $$status

# Prints the fill tables of the 8,192-line organization with round-robin
# replacement for each case
perf-model: $(foreach case,$(FILL_MODEL_CASE),$(FILL_MODEL_DIR)/$(case).txt)
	@for run in $^; do \
	  echo "== $$run"; cat $$run; \
	  grep -q '^DONE cache_fill_model' $$run || { echo "FAIL perf-model: $$run did not finish"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Organizations of 4,096 lines on three source sizes, outside CI
# -----------------------------------------------------------------------------
FILL_ORG_DIR     := $(MODEL_BUILD)/organizations
FILL_ORG_SOURCES := 2700 4096 2048
FILL_ORGS        := folded-4way folded-8way folded-16way skewed-4way linear-4way linear-folded-4way \
                    bank-hashed-4way

# The first plan's organization and victim rule, under every run below
FILL_FIRST_PLAN  := --sets 256 --ways 4 --replacement plru --victim-rule last-reference

FILL_ORG_ARGS_folded-4way           := --index folded
FILL_ORG_ARGS_folded-8way           := --index folded --sets 128 --ways 8
FILL_ORG_ARGS_folded-16way          := --index folded --sets 64 --ways 16
FILL_ORG_ARGS_skewed-4way           := --index skewed --replacement last-use
FILL_ORG_ARGS_linear-4way           := --index linear
FILL_ORG_ARGS_linear-folded-4way    := --index linear-folded
FILL_ORG_ARGS_bank-hashed-4way      := --index folded --bank hashed

# Larger caches, to find the size that meets the budget
FILL_SIZE_ORGS   := skewed-4way-8k skewed-4way-8k-stamp3 skewed-4way-8k-stamp4 folded-8way-8k skewed-4way-16k \
                    folded-16way-64k

FILL_ORG_ARGS_skewed-4way-8k        := --index skewed --replacement last-use --sets 512
FILL_ORG_ARGS_skewed-4way-8k-stamp3 := --index skewed --replacement last-use --sets 512 --stamp-bits 3 \
                                       --stamp-period 128
FILL_ORG_ARGS_skewed-4way-8k-stamp4 := --index skewed --replacement last-use --sets 512 --stamp-bits 4 \
                                       --stamp-period 1024
FILL_ORG_ARGS_folded-8way-8k        := --index folded --sets 256 --ways 8
FILL_ORG_ARGS_skewed-4way-16k       := --index skewed --replacement last-use --sets 1024
FILL_ORG_ARGS_folded-16way-64k      := --index folded --sets 1024 --ways 16

FILL_ORG_RUNS    := $(foreach org,$(FILL_ORGS),$(foreach source,$(FILL_ORG_SOURCES),$(FILL_ORG_DIR)/$(org)_$(source).txt))
FILL_SIZE_RUNS   := $(foreach org,$(FILL_SIZE_ORGS),$(foreach source,$(FILL_ORG_SOURCES),$(FILL_ORG_DIR)/$(org)_$(source).txt))

.PHONY: perf-model-organizations perf-model-sizes

# One run per organization and source size: frame 0 at 0 degrees and on the
# head path of eye 0
$(FILL_ORG_DIR)/%.txt: $(FILL_MODEL_BIN)
	@mkdir -p $(dir $@)
	$(FILL_MODEL_BIN) --case $(FILL_BASE_CASE) --frames 1 --eyes 1 --first-lines 0 $(FILL_FIRST_PLAN) \
	  $(FILL_ORG_ARGS_$(firstword $(subst _, ,$*))) \
	  --source $(lastword $(subst _, ,$*))x$(lastword $(subst _, ,$*)) > $@.part
	mv $@.part $@

# Shared fills per line: compulsory (a), fully associative (b), the
# organization (c) and the organization with lookahead (d)
define fill_org_table
	@printf '%-22s %6s %-10s %8s %8s %8s %8s\n' organization source workload '(a)' '(b)' '(c)' '(d)'
	@for run in $(1); do \
	  name=$$(basename $$run .txt); \
	  awk -v org=$${name%_*} -v source=$${name##*_} ' \
	    /^0 degrees, frame 0/ { workload = "0-degrees" } \
	    /^head path eye 0, frame 0/ { workload = "head-path" } \
	    /new tiles, \(a\)/ { a = $$(NF - 1) } \
	    /\(b\) fully/ { b = $$(NF - 1) } \
	    /\(c\) organization/ { c = $$(NF - 1) } \
	    /\(d\) all fills/ { printf "%-22s %6s %-10s %8s %8s %8s %8s\n", org, source, workload, a, b, c, $$(NF - 1) } \
	    /^FAIL/ { print; failed = 1 } \
	    /^DONE cache_fill_model/ { done = 1 } \
	    END { if (!done) print "FAIL " FILENAME ": run did not finish"; exit failed || !done }' $$run || exit 1; \
	done
endef

perf-model-organizations: $(FILL_ORG_RUNS)
	$(call fill_org_table,$^)

perf-model-sizes: $(FILL_SIZE_RUNS)
	$(call fill_org_table,$^)

# -----------------------------------------------------------------------------
# Round-robin against pseudo-LRU under the request-order rule, outside CI
# -----------------------------------------------------------------------------
FILL_REPL_DIR    := $(MODEL_BUILD)/replacement
FILL_REPL_ORGS   ?= 8192x8 4096x4
FILL_REPL_KINDS  := round-robin plru
FILL_REPL_LIMIT  := 5
# Organization whose rows the decision is taken on
FILL_REPL_DECIDE ?= 8192x8

FILL_REPL_ARGS_8192x8     := --sets 256 --ways 8
FILL_REPL_ARGS_4096x4     := --sets 256 --ways 4
FILL_REPL_ARGS_16384x8    := --sets 512 --ways 8
FILL_REPL_ARGS_8192x8-top := --sets 256 --ways 8 --fold top

FILL_REPL_RUNS   := $(foreach org,$(FILL_REPL_ORGS),$(foreach kind,$(FILL_REPL_KINDS),$(FILL_REPL_DIR)/$(org)_$(kind).txt))

.PHONY: perf-model-replacement

# Both workloads of perf-model, every frame and eye, folded index and parity
# banks, no last-reference rule
$(FILL_REPL_DIR)/%.txt: $(FILL_MODEL_BIN)
	@mkdir -p $(dir $@)
	$(FILL_MODEL_BIN) --case $(FILL_BASE_CASE) --first-lines 0 --victim-rule order --index folded \
	  $(FILL_REPL_ARGS_$(firstword $(subst _, ,$*))) --replacement $(lastword $(subst _, ,$*)) \
	  --band-csv $(FILL_REPL_DIR)/$*_bands.csv > $@.part
	mv $@.part $@

# Shared fills per line without (c) and with (d) lookahead for each frame,
# round-robin over pseudo-LRU, and the decision of the 8,192-line rows
perf-model-replacement: $(FILL_REPL_RUNS)
	@for run in $^; do \
	  name=$$(basename $$run .txt); \
	  awk -v org=$${name%_*} -v kind=$${name##*_} ' \
	    /^0 degrees, frame/ { workload = "0-degrees-f" $$4 + 0 } \
	    /^head path eye [01], frame/ { workload = "head-e" $$4 + 0 "-f" $$6 + 0 } \
	    /new tiles, \(a\)/ { a = $$(NF - 1) } \
	    /\(c\) organization/ { c = $$(NF - 1) } \
	    /\(d\) all fills/ { print org, kind, workload, a, c, $$(NF - 1) } \
	    /^FAIL/ { print "FAIL " FILENAME ": " $$0 > "/dev/stderr"; failed = 1 } \
	    /^DONE cache_fill_model/ { done = 1 } \
	    END { if (!done) print "FAIL " FILENAME ": run did not finish" > "/dev/stderr"; exit failed || !done }' \
	    $$run || exit 1; \
	done > $(FILL_REPL_DIR)/table.txt
	@awk -v limit=$(FILL_REPL_LIMIT) -v decide=$(FILL_REPL_DECIDE) ' \
	  { key = $$1 " " $$3; a[key] = $$4; c[key, $$2] = $$5; d[key, $$2] = $$6; if (!(key in seen)) { seen[key] = 1; order[++n] = key } } \
	  END { \
	    printf "%-8s %-14s %8s %10s %10s %8s %10s %10s %8s\n", "lines", "workload", "(a)", "(c) rr", "(c) plru", "excess", "(d) rr", "(d) plru", "excess"; \
	    worst = -100; rows = 0; \
	    for (i = 1; i <= n; ++i) { \
	      key = order[i]; split(key, part, " "); \
	      if (!((key, "round-robin") in c) || !((key, "plru") in c)) { print "FAIL perf-model-replacement: " key " lacks a run"; exit 1 } \
	      ec = 100 * (c[key, "round-robin"] / c[key, "plru"] - 1); ed = 100 * (d[key, "round-robin"] / d[key, "plru"] - 1); \
	      printf "%-8s %-14s %8.1f %10.1f %10.1f %7.2f%% %10.1f %10.1f %7.2f%%\n", part[1], part[2], a[key], \
	        c[key, "round-robin"], c[key, "plru"], ec, d[key, "round-robin"], d[key, "plru"], ed; \
	      if (part[1] == decide) { rows++; if (ec > worst) worst = ec; if (ed > worst) worst = ed } \
	    } \
	    if (rows == 0) { print "FAIL perf-model-replacement: no rows of " decide; exit 1 } \
	    printf "%s: round-robin costs at most %.2f%% more fills than pseudo-LRU (limit %d%%)\n", decide, worst, limit; \
	    if (worst > limit) print "DECISION pseudo-LRU bits per set in flops"; \
	    else print "DECISION round-robin pointer in the tag row" }' $(FILL_REPL_DIR)/table.txt

# -----------------------------------------------------------------------------
# Flip prefetch with pinned lines, outside CI
# -----------------------------------------------------------------------------
FILL_FLIP_BAND   ?= 64
FILL_FLIP_DIR    := $(MODEL_BUILD)/flip/band$(FILL_FLIP_BAND)
FILL_FLIP_RUNS   := none_4 architecture_4 architecture_5 architecture_6 first-line_4 first-line_5 first-line_6 \
                    first-line_8

.PHONY: perf-model-flip

# A warm flip in each frame of both workloads at the 20-degree case's lead:
# no flip, the architecture's flip trace and the first line's footprints, each
# at several pin limits
$(FILL_FLIP_DIR)/%.txt: $(FILL_MODEL_BIN) fill-model-always
	@mkdir -p $(dir $@)
	$(FILL_MODEL_BIN) --case $(FILL_BASE_CASE) --first-lines 0 --flip-band $(FILL_FLIP_BAND) \
	  --flip $(firstword $(subst _, ,$*)) --pin-limit $(lastword $(subst _, ,$*)) \
	  --flip-csv $(FILL_FLIP_DIR)/$*.csv > $@.part
	mv $@.part $@

# Per flip: flip fills, flip probes and distinct tiles dropped at the limit,
# dropped tiles that the flip band's first line reads, its tiles absent at the
# band's issue, flip probes not reached, pinned lines per set, and the old
# buffer's fills and demand fills per line over the warm-up against the run
# without a flip
perf-model-flip: $(foreach run,$(FILL_FLIP_RUNS),$(FILL_FLIP_DIR)/$(run).txt)
	@for run in $^; do \
	  grep -q '^DONE cache_fill_model' $$run || { echo "FAIL perf-model-flip: $$run did not finish"; exit 1; }; \
	done
	@awk -F, ' \
	  FNR == 1 { next } \
	  { key = $$1 "," $$2; rows++; \
	    if ($$4 == "none") { base[key] = $$18; seen[key] = 1; next } \
	    line[rows] = $$0 } \
	  END { \
	    printf "%-16s %5s %-12s %5s %5s %7s %5s %4s %4s %6s %6s %6s %6s %7s %7s\n", "workload", "frame", "rule", "limit", \
	      "fills", "dropped", "tiles", "read", "cold", "unrchd", "pinned", "old", "demand", "no flip", "excess"; \
	    if (rows == 0) { print "FAIL perf-model-flip: no flips"; exit 1 } \
	    for (i = 1; i <= rows; ++i) { \
	      if (!(i in line)) continue; \
	      split(line[i], f, ","); key = f[1] "," f[2]; \
	      if (!(key in seen)) { print "FAIL perf-model-flip: " key " lacks the run without a flip"; exit 1 } \
	      printf "%-16s %5s %-12s %5s %5s %7s %5s %4s %4s %6s %6s %6.1f %6.1f %7.1f %6.1f%%\n", f[1], f[2], f[4], f[5], \
	        f[8], f[10], f[11], f[12], f[15], f[13], f[16], f[18], f[19], base[key], 100 * (f[18] / base[key] - 1) } }' \
	  $(foreach run,$(FILL_FLIP_RUNS),$(FILL_FLIP_DIR)/$(run).csv)

# -----------------------------------------------------------------------------
# Set index folds against a fully associative cache, outside CI
# -----------------------------------------------------------------------------
FILL_FOLD_DIR    := $(MODEL_BUILD)/folds
FILL_FOLDS       ?= first top middle bottom crossed rotated diagonal top-x11y11 top-x33y33 folded-16k \
                    folded-16k-plru
FILL_FOLD_ARGS   ?=
FILL_FOLD_LIMIT  := 5

# A name without options of its own is a single fold of the model. Two groups
# of four ways take the older of the lines their pointers name.
FILL_FOLD_ORG_top-x11y11      := --fold top --second-fold x11y11 --group-choice older
FILL_FOLD_ORG_top-x33y33      := --fold top --second-fold x33y33 --group-choice older
FILL_FOLD_ORG_folded-16k      := --index folded --sets 512
FILL_FOLD_ORG_folded-16k-plru := --index folded --sets 512 --replacement plru

# Order of preference: a fold on the same rows, two groups, more lines
FILL_FOLD_RANK_top-x11y11      := 2
FILL_FOLD_RANK_top-x33y33      := 2
FILL_FOLD_RANK_folded-16k      := 3
FILL_FOLD_RANK_folded-16k-plru := 3

.PHONY: perf-model-folds

# Both workloads of perf-model, every frame and eye, round-robin unless named
# otherwise, with the fully associative 8,192-line reference (e) beside them
$(FILL_FOLD_DIR)/%.txt: $(FILL_MODEL_BIN)
	@mkdir -p $(dir $@)
	$(FILL_MODEL_BIN) --case $(FILL_BASE_CASE) --first-lines 0 $(or $(FILL_FOLD_ORG_$*),--fold $*) \
	  --band-groups $(FILL_BAND_GROUPS) --band-csv $(FILL_FOLD_DIR)/$*_bands.csv $(FILL_FOLD_ARGS) > $@.part
	mv $@.part $@

# Per fold and workload: fills per line with lookahead (d) and of the
# reference (e), over the whole frame and the barrel bands, and the band with
# the largest excess of (d) over (e). A fold passes when it uses every
# tile-pair bit and no band exceeds the limit.
perf-model-folds: $(foreach fold,$(FILL_FOLDS),$(FILL_FOLD_DIR)/$(fold).txt)
	@for fold in $(FILL_FOLDS); do \
	  run=$(FILL_FOLD_DIR)/$$fold.txt; \
	  grep -q '^DONE cache_fill_model' $$run || { echo "FAIL perf-model-folds: $$run did not finish"; exit 1; }; \
	  grep -q "^FOLD .* every-bit" $$run || { echo "FAIL perf-model-folds: $$run names no fold"; exit 1; }; \
	done
	@for entry in $(foreach fold,$(FILL_FOLDS),$(fold):$(or $(FILL_FOLD_RANK_$(fold)),1)); do \
	  fold=$${entry%:*}; rank=$${entry#*:}; \
	  every=$$(awk '/^FOLD / { print $$4 }' $(FILL_FOLD_DIR)/$$fold.txt); \
	  awk -F, -v fold=$$fold -v every=$$every -v rank=$$rank -v groups=$(FILL_BAND_GROUPS) -v limit=$(FILL_FOLD_LIMIT) ' \
	    BEGIN { count = split(groups, list, ","); \
	      for (i = 1; i <= count; ++i) { n = split(list[i], ends, "-"); for (b = ends[1]; b <= ends[n]; ++b) barrel[b] = 1 } } \
	    FNR == 1 { if ($$14 != "reference") { print "FAIL perf-model-folds: " FILENAME " lacks the reference column"; exit 1 } next } \
	    { key = $$1 "," $$2; gsub(/ /, "-", key); if (!(key in lines)) order[++n_keys] = key; \
	      lines[key] += $$5; all[key] += $$10; reference[key] += $$14; \
	      if ($$3 in barrel) { barrel_lines[key] += $$5; barrel_all[key] += $$10; barrel_reference[key] += $$14 } \
	      excess = 100 * ($$10 / $$14 - 1); \
	      if (!(key in worst) || excess > worst[key]) { worst[key] = excess; worst_band[key] = $$3 } \
	      if (excess > limit) over[key]++ } \
	    END { \
	      if (n_keys == 0) { print "FAIL perf-model-folds: no bands for " fold; exit 1 } \
	      failed = every != "yes"; \
	      for (i = 1; i <= n_keys; ++i) { k = order[i]; \
	        split(k, part, ","); \
	        bd = barrel_lines[k] ? sprintf("%6.1f", barrel_all[k] / barrel_lines[k]) : "     -"; \
	        be = barrel_lines[k] ? sprintf("%6.1f", barrel_reference[k] / barrel_lines[k]) : "     -"; \
	        printf "%-15s %-18s %5d %7.1f %7.1f %7s %7s %7.2f%% %4d %5d\n", fold, part[1] "-f" part[2], \
	          lines[k], all[k] / lines[k], reference[k] / lines[k], bd, be, worst[k], worst_band[k], over[k]; \
	        if (over[k] > 0) failed = 1; if (worst[k] > fold_worst || i == 1) fold_worst = worst[k] } \
	      printf "FOLD %s every-bit %s worst %.2f rank %d %s\n", fold, every, fold_worst, rank, \
	        failed ? "fails" : "passes" }' \
	    $(FILL_FOLD_DIR)/$${fold}_bands.csv || exit 1; \
	done > $(FILL_FOLD_DIR)/table.txt
	@printf '%-15s %-18s %5s %7s %7s %7s %7s %8s %4s %5s\n' fold workload lines '(d)' '(e)' 'barrel' 'barrel' \
	  'excess' band over
	@printf '%-15s %-18s %5s %7s %7s %7s %7s %8s %4s %5s\n' '' '' '' '' '' '(d)' '(e)' 'worst' '' bands
	@grep -v '^FOLD' $(FILL_FOLD_DIR)/table.txt
	@grep '^FOLD' $(FILL_FOLD_DIR)/table.txt
	@awk -v limit=$(FILL_FOLD_LIMIT) ' \
	  /^FOLD/ && $$9 == "passes" && (best == "" || $$8 < rank || ($$8 == rank && $$6 < low)) { best = $$2; low = $$6; rank = $$8 } \
	  END { if (best == "") print "DECISION no organization within " limit "% of the fully associative cache in every band"; \
	        else printf "DECISION %s, worst band %.2f%% above the fully associative cache (limit %d%%)\n", best, low, limit }' \
	  $(FILL_FOLD_DIR)/table.txt

# -----------------------------------------------------------------------------
# Pin limit of the flip trace of the first line, outside CI
# -----------------------------------------------------------------------------
# FILL_PIN_NAME keeps runs with other FILL_PIN_ARGS apart
FILL_PIN_NAME    ?= default
FILL_PIN_DIR     := $(MODEL_BUILD)/pins/$(FILL_PIN_NAME)/band$(FILL_FLIP_BAND)
FILL_PIN_LIMITS  ?= 2 3 4 5 6 8
FILL_PIN_ARGS    ?=
FILL_PIN_RISE    := 5
FILL_PIN_RUNS    := none_8 $(foreach limit,$(FILL_PIN_LIMITS),first-trace_$(limit))

.PHONY: perf-model-pins

$(FILL_PIN_DIR)/%.txt: $(FILL_MODEL_BIN)
	@mkdir -p $(dir $@)
	$(FILL_MODEL_BIN) --case $(FILL_BASE_CASE) --first-lines 0 --flip-band $(FILL_FLIP_BAND) \
	  --flip $(firstword $(subst _, ,$*)) --pin-limit $(lastword $(subst _, ,$*)) $(FILL_PIN_ARGS) \
	  --flip-csv $(FILL_PIN_DIR)/$*.csv > $@.part
	mv $@.part $@

# Per flip and limit, then per limit over every flip: flip tiles dropped at
# the limit, those the first line reads, flip probes not reached by the band's
# issue, the lines the flip trace took from its start to its last probe, and
# the rise of the old buffer's fills over the warm-up against the run without
# a flip. The limit chosen is the lowest that drops no tile and raises the
# old buffer's fills by at most the allowed share.
perf-model-pins: $(foreach run,$(FILL_PIN_RUNS),$(FILL_PIN_DIR)/$(run).txt)
	@for run in $^; do \
	  grep -q '^DONE cache_fill_model' $$run || { echo "FAIL perf-model-pins: $$run did not finish"; exit 1; }; \
	done
	@awk -F, -v rise_limit=$(FILL_PIN_RISE) ' \
	  FNR == 1 { next } \
	  { key = $$1 "," $$2; rows++; \
	    if ($$4 == "none") { base[key] = $$18; seen[key] = 1; next } \
	    line[rows] = $$0 } \
	  END { \
	    if (rows == 0) { print "FAIL perf-model-pins: no flips"; exit 1 } \
	    printf "%-16s %5s %5s %5s %7s %5s %4s %6s %6s %5s %6s %7s %7s\n", "workload", "frame", "limit", "fills", "dropped", \
	      "tiles", "read", "unrchd", "pinned", "warm", "old", "no flip", "rise"; \
	    for (i = 1; i <= rows; ++i) { \
	      if (!(i in line)) continue; \
	      split(line[i], f, ","); key = f[1] "," f[2]; limit = f[5]; \
	      if (!(key in seen)) { print "FAIL perf-model-pins: " key " lacks the run without a flip"; exit 1 } \
	      rise = 100 * (f[18] / base[key] - 1); \
	      if (f[23] == "") { print "FAIL perf-model-pins: " key " lacks the warm-up lines"; exit 1 } \
	      printf "%-16s %5s %5s %5s %7s %5s %4s %6s %6s %5s %6.1f %7.1f %6.2f%%\n", f[1], f[2], limit, f[8], f[10], f[11], \
	        f[12], f[13], f[16], f[23], f[18], base[key], rise; \
	      if (!(limit in flips)) { order[++limits] = limit; tiles[limit] = 0; read[limit] = 0; unreached[limit] = 0; \
	        high[limit] = rise; warm[limit] = 0 } \
	      if (f[23] < 0) unfinished[limit]++; else if (f[23] > warm[limit]) warm[limit] = f[23]; \
	      flips[limit]++; \
	      if (f[11] > tiles[limit]) tiles[limit] = f[11]; \
	      if (f[12] > read[limit]) read[limit] = f[12]; \
	      if (f[13] > unreached[limit]) unreached[limit] = f[13]; \
	      if (rise > high[limit]) high[limit] = rise } \
	    printf "\n%5s %5s %13s %13s %13s %12s %10s\n", "limit", "flips", "tiles dropped", "read dropped", "not reached", \
	      "warm-up", "most rise"; \
	    chosen = ""; \
	    for (i = 1; i <= limits; ++i) { l = order[i]; \
	      printf "%5s %5d %13d %13d %13d %12s %9.2f%%\n", l, flips[l], tiles[l], read[l], unreached[l], \
	        unfinished[l] ? "not done" : warm[l], high[l]; \
	      if (chosen == "" && tiles[l] == 0 && high[l] <= rise_limit) chosen = l } \
	    if (chosen == "") print "DECISION no pin limit drops no flip tile with the old buffer within " rise_limit "%"; \
	    else print "DECISION pin limit " chosen }' \
	  $(foreach run,$(FILL_PIN_RUNS),$(FILL_PIN_DIR)/$(run).csv)
