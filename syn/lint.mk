# Lint of every shipped file list

SLANG ?= slang
LINT_BUILD := $(BUILD)/lint

# Add one line per unit: RTL_LISTS += rtl/pgh_<unit>.f
RTL_LISTS += rtl/pgh_common.f
RTL_LISTS += rtl/pgh_match.f
RTL_LISTS += rtl/pgh_ladder.f
RTL_LISTS += rtl/pgh_ldpc.f
RTL_LISTS += rtl/pgh_chan.f
RTL_LISTS += rtl/pgh_llr.f
RTL_LISTS += rtl/pgh_bch.f
RTL_LISTS += rtl/pgh_regs.f
RTL_LISTS += rtl/pgh_cpl.f
RTL_LISTS += rtl/pgh_scrub.f
RTL_LISTS += rtl/pgh_safe.f
RTL_LISTS += rtl/pgh_top.f

# A list is linted with the module of its own name as top, unless it names its tops here
LINT_TOPS_pgh_common := pgh_ram_1p pgh_ram_1r1w pgh_tmr_reg pgh_rst_sync pgh_fifo
LINT_TOPS_pgh_bch := pgh_bch pgh_bch_arb

lint_tops = $(or $(LINT_TOPS_$(basename $(notdir $(1)))),$(basename $(notdir $(1))))
lint_pairs = $(foreach list,$(RTL_LISTS),$(foreach top,$(call lint_tops,$(list)),$(list)@$(top)))

lint_list = $(firstword $(foreach pair,$(lint_pairs),$(if $(filter %@$(1),$(pair)),$(pair:%@$(1)=%))))
LINT_CHECKS := $(foreach pair,$(lint_pairs),lint-$(lastword $(subst @, ,$(pair))))

.PHONY: lint $(LINT_CHECKS)
lint: $(LINT_CHECKS)

# Lint one top with both tools, so that make -j runs the tops side by side
$(LINT_CHECKS): lint-%:
	@command -v $(VERILATOR) > /dev/null || { echo "lint: $(VERILATOR) not found"; exit 1; }
	@command -v $(SLANG) > /dev/null || { echo "lint: $(SLANG) not found"; exit 1; }
	@mkdir -p $(LINT_BUILD)
	@failed=0; list=$(call lint_list,$*); \
	if $(VERILATOR) --lint-only -Wall -Irtl syn/verilator_waivers.vlt -f $$list --top-module $* \
	    > $(LINT_BUILD)/$*.verilator.log 2>&1; then \
	  echo "lint $* ($$list): verilator clean"; \
	else \
	  cat $(LINT_BUILD)/$*.verilator.log; echo "lint $* ($$list): verilator FAILED"; failed=1; \
	fi; \
	if $(SLANG) -q -Werror -Irtl -f $$list --top $* > $(LINT_BUILD)/$*.slang.log 2>&1; then \
	  echo "lint $* ($$list): slang clean"; \
	else \
	  cat $(LINT_BUILD)/$*.slang.log; echo "lint $* ($$list): slang FAILED"; failed=1; \
	fi; \
	test $$failed -eq 0
