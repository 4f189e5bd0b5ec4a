# Reference model library and self-test. Include from the top Makefile, or run
#   make -f dv/ref/ref.mk ref-selftest BUILD=build
BUILD      ?= build
REF_DIR    := dv/ref
REF_OUT    := $(BUILD)/ref
REF_CXX    ?= g++
REF_FLAGS  := -std=c++17 -O2 -Wall -Wextra -I$(REF_DIR)
REF_SRCS   := $(REF_DIR)/sme_ref_crypto.cpp $(REF_DIR)/sme_ref_layout.cpp \
              $(REF_DIR)/sme_ref_state.cpp $(REF_DIR)/sme_ref_model.cpp \
              $(REF_DIR)/sme_ref_stats.cpp
REF_OBJS   := $(patsubst $(REF_DIR)/%.cpp,$(REF_OUT)/%.o,$(REF_SRCS))

.PHONY: ref-selftest

ref-selftest: $(REF_OUT)/sme_ref_selftest
	$(REF_OUT)/sme_ref_selftest

$(REF_OUT)/%.o: $(REF_DIR)/%.cpp $(REF_DIR)/sme_ref.h
	@mkdir -p $(REF_OUT)
	$(REF_CXX) $(REF_FLAGS) -c $< -o $@

$(REF_OUT)/libsme_ref.a: $(REF_OBJS)
	ar rcs $@ $^

$(REF_OUT)/sme_ref_selftest: $(REF_OUT)/sme_ref_selftest.o $(REF_OUT)/libsme_ref.a
	$(REF_CXX) -o $@ $^ -lcrypto
