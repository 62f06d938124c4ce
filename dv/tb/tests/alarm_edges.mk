# alarms against the descriptor fetch, sub-cycle alarm pulses, alarms with the DMA idle, and alarms
# against the zeroization that an abort opens at the end of a job
ALARM_EDGES_TESTS := test-top-alarm-fetch test-top-alarm-pulse test-top-alarm-dma \
  test-top-alarm-clear
TOP_TESTS += $(ALARM_EDGES_TESTS)

# the power checker's step table holds through the zeroization as well
ALARM_EDGES_ARGS_alarm-clear := +power_check +power_steps

.PHONY: $(ALARM_EDGES_TESTS)

$(ALARM_EDGES_TESTS): test-top-%:
	$(SIM) $(TB_OUT)/$* tb_dpk_top $(SEED) $(TB_SOURCES) +test=top_$(subst -,_,$*) \
	  $(ALARM_EDGES_ARGS_$*)

# the same runs in Verilator, each passing on at least its count of checked records
ALARM_EDGES_RECORDS_alarm-fetch := 40
ALARM_EDGES_RECORDS_alarm-pulse := 19
ALARM_EDGES_RECORDS_alarm-dma := 49
ALARM_EDGES_RECORDS_alarm-clear := 106
VL_ALARM_EDGES := $(addprefix vl-test-top-,alarm-fetch alarm-dma alarm-pulse alarm-clear)
VL_TOP_TESTS += $(VL_ALARM_EDGES)

.PHONY: $(VL_ALARM_EDGES)

vl-test: $(VL_ALARM_EDGES)

$(VL_ALARM_EDGES): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,$(ALARM_EDGES_RECORDS_$*)) +test=top_$(subst -,_,$*) $(ALARM_EDGES_ARGS_$*)
