# Yosys elaboration checks, over the file lists and tops named in syn/lint.mk

YOSYS ?= yosys
ELAB_BUILD := $(BUILD)/lint

ELAB_CHECKS := $(foreach pair,$(lint_pairs),elab-$(lastword $(subst @, ,$(pair)))) elab-tmr

.PHONY: elab $(ELAB_CHECKS)
elab: $(ELAB_CHECKS)

# Elaborate one top
$(filter-out elab-tmr,$(ELAB_CHECKS)): elab-%:
	@command -v $(YOSYS) > /dev/null || { echo "elab: $(YOSYS) not found"; exit 1; }
	@mkdir -p $(ELAB_BUILD)
	@list=$(call lint_list,$*); \
	if $(YOSYS) -q -l $(ELAB_BUILD)/$*.elab.log \
	    -p "read_slang -Irtl -f $$list --top $*; hierarchy -check -top $*; script syn/elab.ys" \
	    > /dev/null 2>&1; then \
	  echo "elab $* ($$list): clean"; \
	else \
	  grep -E -A3 'ERROR|Warning' $(ELAB_BUILD)/$*.elab.log | head -40; \
	  echo "elab $* ($$list): FAILED"; exit 1; \
	fi

# Check that synthesis keeps the three copies of a triplicated register
elab-tmr:
	@command -v $(YOSYS) > /dev/null || { echo "elab: $(YOSYS) not found"; exit 1; }
	@mkdir -p $(ELAB_BUILD)
	@if $(YOSYS) -q -l $(ELAB_BUILD)/tmr_check.log syn/elab_tmr.ys > /dev/null 2>&1; then \
	  echo "elab TMR preservation: 30 flops for two 5-bit pgh_tmr_reg, flat, hierarchical and after flop merging"; \
	else \
	  grep -E -A3 'ERROR' $(ELAB_BUILD)/tmr_check.log; echo "elab TMR preservation: FAILED"; exit 1; \
	fi
