# =============================================================================
# model.mk : reference model library, qld_ref and model self-test
# =============================================================================

MODEL_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_ROOT    := $(abspath $(MODEL_DIR)/..)
MODEL_OBJ     := $(OBJ)/model
MODEL_LIB     := $(OBJ)/libqldmodel.a
MODEL_LIB_OBJ := $(MODEL_OBJ)/qld_model.o $(MODEL_OBJ)/qld_decode.o
MODEL_FLAGS   := -I$(MODEL_DIR) -DQLD_SOURCE_DIR='"$(MODEL_ROOT)"' -pthread
MODEL_TEST    := $(MODEL_OBJ)/test_model

UNIT_TESTS    += unit-model

.PHONY: model unit-model

model: $(MODEL_LIB) $(MODEL_DIR)/qld_ref

# -----------------------------------------------------------------------------
# Objects and library
# -----------------------------------------------------------------------------
$(MODEL_OBJ)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_DIR)/qld_model.h
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) $(MODEL_FLAGS) -c $< -o $@

$(MODEL_OBJ)/qld_ref.o: $(MODEL_ROOT)/sw/qld_regs.h
$(MODEL_OBJ)/qld_ref.o $(MODEL_OBJ)/qld_share_model.o: $(MODEL_DIR)/qld_ref_args.h

$(MODEL_LIB): $(MODEL_LIB_OBJ)
	@rm -f $@
	ar rcs $@ $^

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------
$(MODEL_DIR)/qld_ref: $(MODEL_OBJ)/qld_ref.o $(MODEL_OBJ)/qld_share_model.o $(MODEL_LIB)
	$(CXX) $(CXXFLAGS) -pthread $^ -o $@

$(MODEL_TEST): $(MODEL_OBJ)/test_model.o $(MODEL_LIB)
	$(CXX) $(CXXFLAGS) -pthread $^ -o $@

unit-model: $(MODEL_TEST)
	$(MODEL_TEST)

# -----------------------------------------------------------------------------
# FER threshold against sum-product, outside CI
# -----------------------------------------------------------------------------
FER_CODE        ?= r889
FER_SENSE       ?= soft3
FER_RBER        ?= 1.6e-2:2.05e-2
FER_POINTS      ?= 10
FER_FRAMES      ?= 2000
FER_SEED        ?= 1
FER_CAP         ?= 20
FER_THREADS     ?= 4
FER_LLR         ?= 1,2,4,7,-1,-2,-4,-7
FER_OFFSET      ?= 1
FER_LIMIT       ?= 15
FER_DIR         := $(OBJ)/fer
FER_SWEEP        = --code $(FER_CODE) --sense $(FER_SENSE) --seed $(FER_SEED) --iter-cap $(FER_CAP) \
                   --threads $(FER_THREADS)

# Candidates for fer-tune, each LLR table/offset/limit
FER_TUNE_RBER   ?= 1.0e-2:1.9e-2
FER_TUNE_POINTS ?= 10
FER_TUNE_FRAMES ?= 500
FER_CANDIDATES  ?= 6,6,6,6,-6,-6,-6,-6/1/15 \
                   1,2,4,7,-1,-2,-4,-7/0/15 \
                   1,2,4,7,-1,-2,-4,-7/1/15 \
                   1,2,4,7,-1,-2,-4,-7/2/15 \
                   1,2,4,7,-1,-2,-4,-7/1/5 \
                   0,2,4,7,-1,-2,-4,-7/1/15 \
                   1,2,3,7,-1,-2,-3,-7/1/15 \
                   1,2,4,6,-1,-2,-4,-6/1/15 \
                   1,2,5,7,-1,-2,-5,-7/1/15 \
                   1,3,4,7,-1,-3,-4,-7/1/15 \
                   1,3,5,7,-1,-3,-5,-7/1/15 \
                   2,3,5,7,-2,-3,-5,-7/1/15

.PHONY: fer fer-tune

fer: $(MODEL_DIR)/qld_ref
	@mkdir -p $(FER_DIR)
	set -o pipefail; nice $(MODEL_DIR)/qld_ref fer $(FER_SWEEP) --rber $(FER_RBER) --points $(FER_POINTS) \
	  --frames $(FER_FRAMES) --llr $(FER_LLR) --offset $(FER_OFFSET) --limit $(FER_LIMIT) | tee $(FER_DIR)/model.txt
	set -o pipefail; nice python3 ref/spa.py $(FER_SWEEP) --rber $(FER_RBER) --points $(FER_POINTS) \
	  --frames $(FER_FRAMES) --qld-ref $(MODEL_DIR)/qld_ref --against $(FER_DIR)/model.txt | tee $(FER_DIR)/spa.txt

fer-tune: $(MODEL_DIR)/qld_ref
	@printf '%-22s %6s %5s  %s\n' llr offset limit threshold
	@set -o pipefail; for candidate in $(FER_CANDIDATES); do \
	  IFS=/ read -r llr offset limit <<< "$$candidate"; \
	  threshold=$$(nice $(MODEL_DIR)/qld_ref fer $(FER_SWEEP) --rber $(FER_TUNE_RBER) --points $(FER_TUNE_POINTS) \
	    --frames $(FER_TUNE_FRAMES) --llr $$llr --offset $$offset --limit $$limit | sed -n 's/^threshold //p') || exit 1; \
	  test -n "$$threshold" || exit 1; \
	  printf '%-22s %6s %5s  %s\n' $$llr $$offset $$limit $$threshold; \
	done

# -----------------------------------------------------------------------------
# Pass-level fair-share model, outside CI
# -----------------------------------------------------------------------------
SHARE_SEEDS     ?= 7 1 2
SHARE_SCENARIOS ?= all
SHARE_OPTIONS   ?=
SHARE_RULES     ?= --quantum 8 --credit-limit 640 --debt-limit 1280 --grace 2048 --entitle 4 --job-term 1024 \
                   --no-context-first on --pick-key deficit --displaced owed --grace-credit on
SHARE_DIR       := $(OBJ)/share

.PHONY: share-model

share-model: $(MODEL_DIR)/qld_ref
	@mkdir -p $(SHARE_DIR)
	set -o pipefail; for seed in $(SHARE_SEEDS); do \
	  $(MODEL_DIR)/qld_ref share --scenario $(SHARE_SCENARIOS) $(SHARE_RULES) $(SHARE_OPTIONS) --seed $$seed \
	    --cache $(SHARE_DIR) || exit 1; \
	done | tee $(SHARE_DIR)/share.txt
