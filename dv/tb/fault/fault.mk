# Top-level fault campaigns, in Verilator on the shared build, which runs a decapsulation faster
# than the simulator does. A fault is meant to break what the bound checkers check, so their error
# messages do not stop a run; the campaign judges the outputs of each job itself.
FAULT_VL_ARGS := +verilator+error+limit+100000000
FAULT_HQC5_FAULTS := 72
FAULT_PLACES := dv/tb/fault/top_fault_places.svh

# in CI through the coverage runs, which also gives the names below their own meaning
VL_FAULT := fault-sample skip-sample fault-keysel
VL_TOP_TESTS += $(addprefix vl-test-top-,$(VL_FAULT))

# CI sample sizes: faults over the place groups, single skips (taken from the front of the
# sample's step order) and two-job skip cases, and select flip jobs spread over the select bits
FAULT_SAMPLE_FAULTS ?= 24
SKIP_SAMPLE_STEPS ?= 8
SKIP_SAMPLE_PAIRS ?= 2
FAULT_KEYSEL_JOBS ?= 66
FAULT_SAMPLE_ARGS_fault-sample := +faults=$(FAULT_SAMPLE_FAULTS)
FAULT_SAMPLE_ARGS_skip-sample := +skips=$(SKIP_SAMPLE_STEPS) +skip_pairs=$(SKIP_SAMPLE_PAIRS)
FAULT_SAMPLE_ARGS_fault-keysel := +jobs=$(FAULT_KEYSEL_JOBS)

# the place list against a fresh enumeration of dpk_cmp's flops
UNIT_TESTS += test-fault-places

.PHONY: test-top-fault test-top-fault-sample test-top-skip test-top-skip-sample \
  test-top-fault-keysel test-fault-places fault-places $(addprefix vl-test-top-,$(VL_FAULT))

vl-test: $(addprefix vl-test-top-,$(VL_FAULT))

test-top-fault-sample: vl-test-top-fault-sample
test-top-skip-sample: vl-test-top-skip-sample
test-top-fault-keysel: vl-test-top-fault-keysel

# the fault-free job of each run is checked by the scoreboard, so each passes on one record; a
# sample that injects no fault fails
$(addprefix vl-test-top-,$(VL_FAULT)): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,1) +test=top_$(subst -,_,$*) $(FAULT_SAMPLE_ARGS_$*) $(FAULT_VL_ARGS)

# Outside CI: the full campaign at HQC-1 with a fault-free job of every class, and a smaller one at
# HQC-5, each cut into shards that run side by side under make -j. A shard draws the faults ahead
# of its own part without running them.
FAULT_HQC1_FAULTS := 360
FAULT_HQC1_SHARDS := 0 1 2 3 4 5
FAULT_HQC5_SHARDS := 0 1 2 3
FAULT_SHARD_RUNS := $(addprefix fault-hqc1-,$(FAULT_HQC1_SHARDS)) \
  $(addprefix fault-hqc5-,$(FAULT_HQC5_SHARDS))

.PHONY: $(FAULT_SHARD_RUNS)

$(FAULT_SHARD_RUNS): fault-%: $(VL_BIN)
	@set=$(word 1,$(subst -, ,$*)); shard=$(word 2,$(subst -, ,$*)); \
	case $$set in \
	  hqc1) total=$(FAULT_HQC1_FAULTS); shards=$(words $(FAULT_HQC1_SHARDS)) ;; \
	  *) total=$(FAULT_HQC5_FAULTS); shards=$(words $(FAULT_HQC5_SHARDS)) ;; \
	esac; \
	size=$$(( total / shards )); \
	$(call VL_RUN,fault-$*,7) +test=top_fault +set=$$set +fault_first=$$(( shard * size )) \
	  +faults=$$size $(FAULT_VL_ARGS)

# the totals add the last table row of every shard
test-top-fault: $(FAULT_SHARD_RUNS)
	@for run in $(FAULT_SHARD_RUNS); do \
	  echo "$$run $$(grep '^  all ' $(VL_OUT)/$$run/run.$(SEED).log | tail -n 1)"; \
	done | awk '{ split($$1, name, "-"); set = name[2]; rows[set]++; \
	  for (i = 3; i <= 7; i++) sum[set, i] += $$i } END { for (set in rows) \
	  printf "fault campaign at %s, %d shards: %d injected, %d changed, %d hung, %d forbidden, " \
	    "%d not reached\n", set, rows[set], sum[set, 3], sum[set, 4], sum[set, 5], sum[set, 6], \
	    sum[set, 7] }'

test-top-skip: $(VL_BIN)
	$(call VL_RUN,skip-hqc1,1) +test=top_skip +set=hqc1 $(FAULT_VL_ARGS)

test-fault-places:
	python3 dv/tb/fault/gen_places.py --check

fault-places:
	python3 dv/tb/fault/gen_places.py
