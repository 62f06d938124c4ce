FORMAL_OUT := $(BUILD)/formal

# (proof, sby file, output folder, tasks), one make job per task so that make -j spreads the tasks
# a task passes only if SymbiYosys ends it with PASS, and an undecided or timed-out one fails the target
define FORMAL_template
.PHONY: formal-$(1) $(addprefix formal-$(1)-,$(4))
formal: formal-$(1)
formal-$(1): $(addprefix formal-$(1)-,$(4))

$(addprefix formal-$(1)-,$(4)): formal-$(1)-%:
	@mkdir -p $(3)
	@rm -f $(3)/$$*.rc
	@start=$$$$(date +%s); \
	sby -f -d $(3)/$$* $(2) $$* > $(3)/$$*.log 2>&1; \
	rc=$$$$?; \
	result=$$$$(grep -o "DONE ([A-Z]*" $(3)/$$*.log | tail -n 1 | cut -c7-); \
	echo "formal-$(1) $$*: $$$${result:-no result}, exit $$$$rc, $$$$(( $$$$(date +%s) - start )) s" \
	  | tee $(3)/$$*.rc; \
	test $$$$rc -eq 0 && test "$$$$result" = PASS
endef

# the longest tasks first, so that make -j starts them first
formal: formal-mul-hide_m17 formal-mul-reach_hide formal-seq-keys formal-cmp-reach_select \
  formal-cmp-select formal-draw-rm formal-draw-rs formal-prng-fields formal-mul-hide_m16_wrap \
  formal-draw-reach_rs formal-draw-reach_rm formal-host-reach_rings formal-host-rings \
  formal-mul-hide_m16 formal-prng-reach formal-draw-reach_keccak formal-draw-samp formal-dma-read \
  formal-seq-sweep formal-cmp-keyport formal-dma-reach formal-draw-reach_samp formal-draw-keccak \
  formal-prng-progress formal-route-reach

$(eval $(call FORMAL_template,mul,dv/formal/mul/sweep.sby,$(BUILD)/mul/formal,$(MUL_FORMAL_TASKS)))
$(eval $(call FORMAL_template,dma,dv/formal/dma/dma.sby,$(FORMAL_OUT)/dma,flight read write reach reach_read))
$(eval $(call FORMAL_template,cmp,dv/formal/cmp/cmp.sby,$(FORMAL_OUT)/cmp,\
  select keyport reach reach_select))
$(eval $(call FORMAL_template,host,dv/formal/host/host.sby,$(FORMAL_OUT)/host,admit reach rings reach_rings))
$(eval $(call FORMAL_template,seq,dv/formal/seq/seq.sby,$(FORMAL_OUT)/seq,sweep keys reach))
$(eval $(call FORMAL_template,route,dv/formal/route/route.sby,$(FORMAL_OUT)/route,\
  steps reach hold reach_hold))
$(eval $(call FORMAL_template,prng,dv/formal/prng/prng.sby,$(FORMAL_OUT)/prng,fields progress reach))
$(eval $(call FORMAL_template,draw,dv/formal/draw/draw.sby,$(FORMAL_OUT)/draw,\
  rs reach_rs rm reach_rm reach_keccak samp reach_samp keccak reach_mul reach_cmp mul cmp))

# the covers of the randomness hold, one task per unit
.PHONY: formal-draw-reach
formal-draw-reach: $(addprefix formal-draw-reach_,keccak samp mul rm rs cmp)
