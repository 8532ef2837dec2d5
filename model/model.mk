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

$(MODEL_LIB): $(MODEL_LIB_OBJ)
	@rm -f $@
	ar rcs $@ $^

# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------
$(MODEL_DIR)/qld_ref: $(MODEL_OBJ)/qld_ref.o $(MODEL_LIB)
	$(CXX) $(CXXFLAGS) -pthread $^ -o $@

$(MODEL_TEST): $(MODEL_OBJ)/test_model.o $(MODEL_LIB)
	$(CXX) $(CXXFLAGS) -pthread $^ -o $@

unit-model: $(MODEL_TEST)
	$(MODEL_TEST)
