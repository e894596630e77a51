# Yosys elaboration checks, over the file lists and tops named in syn/lint.mk

YOSYS ?= yosys
ELAB_BUILD := $(BUILD)/lint

.PHONY: elab
elab:
	@command -v $(YOSYS) > /dev/null || { echo "elab: $(YOSYS) not found"; exit 1; }
	@mkdir -p $(ELAB_BUILD)
	@failed=0; \
	for pair in $(lint_pairs); do \
	  list=$${pair%@*}; top=$${pair#*@}; \
	  if $(YOSYS) -q -l $(ELAB_BUILD)/$$top.elab.log \
	      -p "read_slang -Irtl -f $$list --top $$top; hierarchy -check -top $$top; script syn/elab.ys" \
	      > /dev/null 2>&1; then \
	    echo "elab $$top ($$list): clean"; \
	  else \
	    grep -E -A3 'ERROR|Warning' $(ELAB_BUILD)/$$top.elab.log | head -40; \
	    echo "elab $$top ($$list): FAILED"; failed=1; \
	  fi; \
	done; \
	if $(YOSYS) -q -l $(ELAB_BUILD)/tmr_check.log syn/elab_tmr.ys > /dev/null 2>&1; then \
	  echo "elab TMR preservation: 30 flops for two 5-bit pgh_tmr_reg, flat, hierarchical and after flop merging"; \
	else \
	  grep -E -A3 'ERROR' $(ELAB_BUILD)/tmr_check.log; echo "elab TMR preservation: FAILED"; failed=1; \
	fi; \
	test $$failed -eq 0
