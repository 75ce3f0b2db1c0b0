# Runs every proof folder: its own Makefile when it has one, otherwise each of its .sby files
FORMAL_DIRS := $(sort $(patsubst %/,%,$(dir $(wildcard */*.sby))))
# The TCM proof takes about eleven minutes, longer than the other folders together on two cores,
# so under make -j it takes the first job slot
FORMAL_FIRST ?= tcm
FORMAL_ORDER := $(filter $(FORMAL_FIRST),$(FORMAL_DIRS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_DIRS))
OUT_DIR     ?= $(abspath ../build/formal)
SBY         ?= sby

.PHONY: formal $(FORMAL_DIRS)

formal: $(FORMAL_ORDER)
	@test -n "$(FORMAL_DIRS)" || { echo "no proofs found"; exit 1; }
	@echo "formal: $(words $(FORMAL_DIRS)) proof folders passed ($(FORMAL_DIRS))"

$(FORMAL_DIRS):
	@if [ -f $@/Makefile ]; then \
	  $(MAKE) -C $@ formal; \
	else \
	  for proof in $@/*.sby; do \
	    name=$$(basename $$proof .sby); \
	    mkdir -p $(OUT_DIR)/$@; \
	    (cd $@ && $(SBY) -f --prefix $(OUT_DIR)/$@/$$name $$name.sby) || exit 1; \
	  done; \
	fi
