# equivalence of the waived mutants, each a miter of its unit and the mutant copy from one reset
MUTANTS_EQ_OUT := $(BUILD)/mutants-eq

# (row, sby file, file lists); a row passes only if SymbiYosys proves it, and a counterexample, an
# undecided run or the time limit fails it
define MUTANTS_EQ_template
.PHONY: mutants-eq-$(1)
mutants-eq: mutants-eq-$(1)

mutants-eq-$(1):
	@rm -rf $(MUTANTS_EQ_OUT)/$(1)
	@python3 dv/mutants/eq/apply.py $(1) $(MUTANTS_EQ_OUT)/$(1) $(3)
	@start=$$$$(date +%s); \
	EQ_DIR=$(abspath $(MUTANTS_EQ_OUT)/$(1)) sby -f -d $(MUTANTS_EQ_OUT)/$(1)/sby $(2) \
	  > $(MUTANTS_EQ_OUT)/$(1)/sby.log 2>&1; \
	rc=$$$$?; \
	result=$$$$(grep -o "DONE ([A-Z]*" $(MUTANTS_EQ_OUT)/$(1)/sby.log | tail -n 1 | cut -c7-); \
	echo "mutants-eq $(1): $$$${result:-no result}, exit $$$$rc, $$$$(( $$$$(date +%s) - start )) s"; \
	test $$$$rc -eq 0 && test "$$$$result" = PASS
endef

.PHONY: mutants-eq
$(eval $(call MUTANTS_EQ_template,M33,dv/mutants/eq/m33.sby,rtl/lib/lib.f rtl/host/host.f))

# under a minute on one core, so CI can take it
MUTANTS_EQ_CI := mutants-eq
