# alarms against the descriptor fetch, sub-cycle alarm pulses, and alarms with the DMA idle
ALARM_EDGES_TESTS := test-top-alarm-fetch test-top-alarm-pulse test-top-alarm-dma
TOP_TESTS += $(ALARM_EDGES_TESTS)

.PHONY: $(ALARM_EDGES_TESTS)

$(ALARM_EDGES_TESTS): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_$(subst -,_,$*)

# the same runs in Verilator, each passing on at least its count of checked records
ALARM_EDGES_RECORDS_alarm-fetch := 40
ALARM_EDGES_RECORDS_alarm-pulse := 19
ALARM_EDGES_RECORDS_alarm-dma := 49
VL_ALARM_EDGES := $(addprefix vl-test-top-,alarm-fetch alarm-dma alarm-pulse)
VL_TOP_TESTS += $(VL_ALARM_EDGES)

.PHONY: $(VL_ALARM_EDGES)

vl-test: $(VL_ALARM_EDGES)

$(VL_ALARM_EDGES): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,$(ALARM_EDGES_RECORDS_$*)) +test=top_$(subst -,_,$*)
