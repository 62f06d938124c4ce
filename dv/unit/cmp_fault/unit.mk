CMP_FAULT_OUT := $(BUILD)/cmp_fault
CMP_FAULT_RTL := dv/unit/cmp/rtl.f
CMP_FAULT_PKG := rtl/lib/dpk_pkg.sv rtl/cmp/dpk_cmp_pkg.sv
CMP_FAULT_SHARDS := 0 1
CMP_FAULT_OPT := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
CMP_FAULT_BIN := $(CMP_FAULT_OUT)/obj/Vtb_cmp_fault
CMP_FAULT_LOGS := $(foreach s,$(CMP_FAULT_SHARDS),$(CMP_FAULT_OUT)/shard$(s).log)
CMP_FAULT_DIRECTED := $(CMP_FAULT_OUT)/directed.log
CMP_FAULT_FLOPS := t:\$$_*FF* t:\$$_*LATCH* t:\$$_SR_*

UNIT_TESTS += test-cmp-fault

.PHONY: test-cmp-fault cmp-fault-build cmp-fault-directed \
  $(addprefix cmp-fault-shard,$(CMP_FAULT_SHARDS))

# flip, stuck-at-0 and stuck-at-1 of every register bit of dpk_cmp at every cycle of a short job,
# and the directed cases on the output register's load enable and the select's draw counter
test-cmp-fault: $(addprefix cmp-fault-shard,$(CMP_FAULT_SHARDS)) cmp-fault-directed
	$(PYTHON) dv/unit/cmp_fault/summary.py --directed $(CMP_FAULT_DIRECTED) $(CMP_FAULT_LOGS)

# the copy is remade from the RTL on every run, so the register list follows the design
cmp-fault-build: venv
	rm -rf $(CMP_FAULT_OUT)
	mkdir -p $(CMP_FAULT_OUT)
	yosys -q -l $(CMP_FAULT_OUT)/netlist.log -p "read_slang --top dpk_cmp -f $(CMP_FAULT_RTL); \
	  hierarchy -top dpk_cmp; proc; memory; flatten; opt_clean; \
	  write_json $(CMP_FAULT_OUT)/netlist.json; simplemap; \
	  tee -q -o $(CMP_FAULT_OUT)/netlist_flops.txt select -count $(CMP_FAULT_FLOPS)"
	$(PYTHON) dv/unit/cmp_fault/instrument.py --netlist $(CMP_FAULT_OUT)/netlist.json \
	  --top dpk_cmp --flops $(CMP_FAULT_OUT)/netlist_flops.txt --module dpk_cmp_fault \
	  --out-json $(CMP_FAULT_OUT)/copy.json --out-map $(CMP_FAULT_OUT)/fault_map.svh \
	  --out-list $(CMP_FAULT_OUT)/registers.tsv --require out_loads_q --require sel_write_q \
	  --require phase_q --require state_q
	yosys -q -l $(CMP_FAULT_OUT)/copy.log -p "read_json $(CMP_FAULT_OUT)/copy.json; \
	  hierarchy -top dpk_cmp_fault; check -assert; bwmuxmap; bmuxmap; demuxmap; \
	  write_verilog -noattr $(CMP_FAULT_OUT)/dpk_cmp_fault.v"
	verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --x-assign fast \
	  --x-initial fast --unroll-count 4 --unroll-stmts 64 --output-split 20000 \
	  --output-split-cfuncs 2000 -MAKEFLAGS "$(CMP_FAULT_OPT)" --top-module tb_cmp_fault \
	  -Mdir $(CMP_FAULT_OUT)/obj +incdir+$(CMP_FAULT_OUT) \
	  $(CMP_FAULT_PKG) $(CMP_FAULT_OUT)/dpk_cmp_fault.v dv/unit/cmp_fault/tb_cmp_fault.sv \
	  > $(CMP_FAULT_OUT)/build.log 2>&1 || { tail -n 40 $(CMP_FAULT_OUT)/build.log; exit 1; }
	if grep -q -- '-march=native' $(CMP_FAULT_OUT)/build.log $(CMP_FAULT_OUT)/obj/*.mk; then \
	  echo "FAIL -march=native in the C++ flags"; exit 1; fi

# a shard records its exit code in its log and leaves the verdict to the summary, so that a
# failing shard still gets its counts and cases printed
$(addprefix cmp-fault-shard,$(CMP_FAULT_SHARDS)): cmp-fault-shard%: cmp-fault-build
	rm -f $(CMP_FAULT_OUT)/shard$*.log
	timeout 1200 $(CMP_FAULT_BIN) +verilator+seed+$$(( $(SEED) + $* )) +l=120 +n=100 \
	  +shard=$* +shards=$(words $(CMP_FAULT_SHARDS)) > $(CMP_FAULT_OUT)/shard$*.log 2>&1; \
	  echo "exit code $$?" >> $(CMP_FAULT_OUT)/shard$*.log

cmp-fault-directed: cmp-fault-build
	rm -f $(CMP_FAULT_DIRECTED)
	timeout 600 $(CMP_FAULT_BIN) +verilator+seed+$(SEED) +l=120 +n=100 +directed=1 \
	  > $(CMP_FAULT_DIRECTED) 2>&1; echo "exit code $$?" >> $(CMP_FAULT_DIRECTED)
