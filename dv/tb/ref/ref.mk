# ----------------------------------------------------------------------------
# ref.mk
# TSO reference model library and self-test
# ----------------------------------------------------------------------------

REF_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REF_BUILD    := build/ref
REF_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -Werror

REF_SRCS     := $(REF_DIR)/lgh_tso_model.cpp \
                $(REF_DIR)/lgh_tso_checker.cpp \
                $(REF_DIR)/lgh_litmus.cpp
REF_HDRS     := $(wildcard $(REF_DIR)/*.h)
REF_OBJS     := $(patsubst $(REF_DIR)/%.cpp,$(REF_BUILD)/%.o,$(REF_SRCS))
REF_LIB      := $(REF_BUILD)/liblgh_ref.a
REF_TEST     := $(REF_BUILD)/test_ref
REF_INCLUDE  := -I$(REF_DIR)
REF_LIMIT    ?= 300

include dv/run_limit.mk

.PHONY: ref-lib test-ref

ref-lib: $(REF_LIB)

$(REF_BUILD):
	mkdir -p $@

$(REF_OBJS) $(REF_BUILD)/test_ref.o: $(REF_BUILD)/%.o: $(REF_DIR)/%.cpp $(REF_HDRS) | $(REF_BUILD)
	$(CXX) $(REF_CXXFLAGS) $(REF_INCLUDE) -c $< -o $@

$(REF_LIB): $(REF_OBJS)
	rm -f $@
	$(AR) rcs $@ $^

$(REF_TEST): $(REF_BUILD)/test_ref.o $(REF_LIB)
	$(CXX) $(REF_CXXFLAGS) $^ -o $@

# Keep the full report in the log and show only the verdict lines, also of a
# failing run. A pass needs the final line over at least one check.
REF_SHOW     = grep -E '^(PASS|FAIL)' $(REF_BUILD)/test_ref.log || true; \
               echo "test-ref: log in $(REF_BUILD)/test_ref.log";

test-ref: $(REF_TEST)
	@$(call limited_run,test-ref,$(REF_TEST) > $(REF_BUILD)/test_ref.log 2>&1,$(REF_LIMIT),$(REF_SHOW)); \
	  tail -n 1 $(REF_BUILD)/test_ref.log | grep -Eq '^PASS: [1-9][0-9]* checks, 0 failures$$' || \
	    { echo "FAIL test-ref: the log does not end in a PASS line over at least one check"; exit 1; }
