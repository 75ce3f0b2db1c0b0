# Runs every proof folder: its own Makefile when it has one, otherwise each of its .sby files
FORMAL_DIRS := $(sort $(patsubst %/,%,$(dir $(wildcard */*.sby))))
OUT_DIR     ?= $(abspath ../build/formal)
SBY         ?= sby

.PHONY: formal $(FORMAL_DIRS)

formal: $(FORMAL_DIRS)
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
