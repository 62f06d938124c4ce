FORMAL_OUT := $(BUILD)/formal

# proof name, sby file, tasks; two tasks at a time, and a task that is not proved fails the target
define FORMAL_template
.PHONY: formal-$(1)
formal: formal-$(1)

formal-$(1):
	mkdir -p $$(FORMAL_OUT)/$(1)
	rm -f $$(FORMAL_OUT)/$(1)/*.rc
	@echo $(3) | tr ' ' '\n' | xargs -P 2 -I{} sh -c \
	  'start=$$$$(date +%s); \
	   sby -f -d $$(FORMAL_OUT)/$(1)/{} $(2) {} > $$(FORMAL_OUT)/$(1)/{}.log 2>&1; \
	   rc=$$$$?; echo "{}: exit $$$$rc, $$$$(( $$$$(date +%s) - start )) s" > $$(FORMAL_OUT)/$(1)/{}.rc'
	@fail=0; \
	for task in $(3); do \
	  grep -h "DONE" $$(FORMAL_OUT)/$(1)/$$$$task.log || echo "$(1) $$$$task: no result"; \
	  cat $$(FORMAL_OUT)/$(1)/$$$$task.rc 2>/dev/null; \
	  grep -q "exit 0," $$(FORMAL_OUT)/$(1)/$$$$task.rc || fail=1; \
	done; \
	exit $$$$fail
endef

$(eval $(call FORMAL_template,dma,dv/formal/dma/dma.sby,flight read write reach reach_read))
$(eval $(call FORMAL_template,cmp,dv/formal/cmp/cmp.sby,keyport reach))
$(eval $(call FORMAL_template,host,dv/formal/host/host.sby,admit reach))
$(eval $(call FORMAL_template,seq,dv/formal/seq/seq.sby,sweep reach))
$(eval $(call FORMAL_template,prng,dv/formal/prng/prng.sby,fields reach))
