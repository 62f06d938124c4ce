# top-level testbench in Verilator, for line, branch and cover-point coverage

VL_OUT := $(BUILD)/vl
VL_OBJ := $(VL_OUT)/obj
VL_BIN := $(VL_OBJ)/Vtb_dpk_top
VL_JOBS ?= $(shell n=$$(nproc); echo $$(( n < 4 ? n : 4 )))
VL_CFLAGS := -fno-var-tracking
VL_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 --unroll-stmts 64 \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 -j $(VL_JOBS) \
  -CFLAGS "$(VL_CFLAGS)" --top-module tb_dpk_top
VL_SOURCES := dv/tb/vl.vlt -f $(RTL_LIST) -f dv/tb/tb.f $(abspath $(MODEL_DPI_A))

# make -n runs every recipe line that names the sub-make, so the compile line is left out under
# -n, or it would append a build result to build.log that never happened.
# Each test body is one coroutine of up to 100,000 lines, because Verilator inlines every task at
# each call, and at -O1 the compiler spends minutes on each. The files that hold a body move to
# the -O0 class, which halves the build's CPU time and leaves the run times as they were, since
# the design and the checkers stay at -O1. VL_BUILD_JOBS gives the compile a job count of its own
# instead of the calling make's slots.
define VL_COMPILE
jobs=$(VL_BUILD_JOBS:%=-j%); \
[ -n "$$jobs" ] || case " $$MAKEFLAGS" in *jobserver*) ;; *) jobs=-j$(VL_JOBS) ;; esac; \
classes() { sed -n "/^$$1 += \\\\$$/,/^$$/p" $(VL_OBJ)/Vtb_dpk_top_classes.mk | \
  awk 'NR > 1 && NF {print $$1}'; }; \
bodies=$$(cd $(VL_OBJ) && grep -l '__PVT__test_matched = 1U' Vtb_dpk_top_tb_dpk_top__*.cpp | \
  sed 's/\.cpp$$//'); \
fast=$$(classes VM_CLASSES_FAST | grep -vxF -e "$$bodies"); \
slow="$$(classes VM_CLASSES_SLOW) $$bodies"; \
echo "$$(echo $$bodies | wc -w) test body files at" \
  "$(patsubst OPT_SLOW=%,%,$(filter OPT_SLOW=%,$(VL_OPT)))" | tee -a $(VL_OUT)/build.log; \
/usr/bin/time -f '%e %U %S' -o $(VL_OUT)/compile.time \
  $(MAKE) $$jobs -C $(VL_OBJ) -f Vtb_dpk_top.mk $(VL_OPT) VM_CLASSES_FAST="$$(echo $$fast)" \
  VM_CLASSES_SLOW="$$(echo $$slow)" >> $(VL_OUT)/build.log 2>&1; rc=$$?; \
cat $(VL_OUT)/verilate.time $(VL_OUT)/compile.time | awk -v rc=$$rc '{wall += $$1; cpu += $$2 + $$3} \
  NR == 1 {verilate = $$1} END {printf "verilator build: exit %d, %d s (%d s to verilate), " \
  "%d s of CPU\n", rc, wall, verilate, cpu}' | tee -a $(VL_OUT)/build.log; \
if [ $$rc -ne 0 ]; then tail -n 40 $(VL_OUT)/build.log; exit 1; fi
endef

.PHONY: vl-build

vl-build: $(VL_BIN)

# the C++ compile is a sub-make, so under make -j it takes its jobs from the calling make and runs
# beside the other targets without loading the machine past its job count, unless VL_BUILD_JOBS
# is set
$(VL_BIN): $(shell find rtl dv/tb dv/chk dv/cov -name '*.sv*' -o -name '*.f' 2>/dev/null) \
  $(MODEL_DPI_A) dv/tb/vl.mk
	rm -rf $(VL_OBJ)
	mkdir -p $(VL_OBJ)
	echo "compiler flags: $(VL_OPT) $(VL_CFLAGS), model: $(MODEL_CFLAGS)"
	/usr/bin/time -f '%e %U %S' -o $(VL_OUT)/verilate.time \
	  verilator $(VL_FLAGS) -Mdir $(VL_OBJ) $(VL_SOURCES) > $(VL_OUT)/build.log 2>&1 \
	  || { tail -n 40 $(VL_OUT)/build.log; exit 1; }
	$(if $(DRY_RUN),: the C++ compile is skipped under make -n,$(VL_COMPILE))
	if grep -q -- '-march=native' $(VL_OUT)/build.log $(VL_OBJ)/*.mk; then \
	  echo "FAIL -march=native in the C++ flags"; exit 1; fi

# tests run in Verilator, each with its coverage file; NAME is the simulator target's name without
# its test- prefix, and top- in front for the key generation and KEM tests
VL_TOP_TESTS :=
VL_COV := $(BUILD)/cov

# shell and error tests, no job runs to its end
VL_SHELL := regs desc-err param-err window ring-fault bus-err abort alarm rr rings cpl-full reset idle
# every job checked against the model over DPI, and the keygen job recomputed from its dump
VL_JOBS_TOP := keygen keygen-hiding abort-run alarm-run bus-job ctx-mix keyport encaps
VL_MUL := mul-lanes mul-lanes-hiding
VL_KG := kg-basic kg-abort kg-alarm kg-reset kg-bus-err kg-masks
VL_KEM := kem-basic kem-once
VL_KEM_PLAIN := kem-cycles
# one job per run on the model's keys and ciphertexts, and one tampered class per run
VL_KEM_OP := $(addprefix kem-op-,$(KEM_OPS))
VL_KEM_REJECT := $(addprefix kem-reject-class-,$(KEM_REJECT_CLASSES))
# resets in mid-traffic on each port
VL_PORTS := reset-ports
# shell tests whose records are checked, the short job's aborts against the model over DPI
VL_CHECKED := abort-offsets entropy
# some 340 jobs, as long as the longest KEM run
VL_CHECKED_LONG := mul-abort-offsets
# known-answer jobs against the model over DPI
VL_KAT := kat-mix kat-abort kat-alarm kat-lock kat-desc

# longest first, so that under make -j the last to finish is a short one; the runs that other
# files add go to the end of the list, and the long ones among them are named in VL_TOP_FIRST
VL_TOP_FIRST := $(addprefix vl-test-top-,fault-sample fault-keysel mul-abort-offsets kem-basic \
  key-zero cmp-stop keygen-contexts)
VL_TOP_TESTS += $(addprefix vl-test-top-,$(VL_CHECKED_LONG) $(VL_KEM) $(VL_KEM_REJECT) $(VL_KEM_OP) \
  $(VL_KG) $(VL_JOBS_TOP) $(VL_KAT) $(VL_CHECKED) $(VL_MUL) $(VL_KEM_PLAIN) $(VL_PORTS) $(VL_SHELL))

.PHONY: vl-test $(VL_TOP_TESTS)

vl-test: $(VL_TOP_TESTS)

VL_RUN = dv/tb/vl_run.sh $(VL_BIN) $(VL_OUT)/$(1) $(SEED) $(VL_COV)/top-$(1).dat $(2)

$(addprefix vl-test-top-,$(VL_SHELL)): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,0) +test=top_$(subst -,_,$*)

$(addprefix vl-test-top-,$(VL_CHECKED) $(VL_CHECKED_LONG) $(VL_KAT)): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,1) +test=top_$(subst -,_,$*)

$(addprefix vl-test-top-,$(VL_JOBS_TOP)): vl-test-top-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/$*/jobs.dump
	$(call VL_RUN,$*,1) +test=top_$(subst -,_,$*) +dump=$(VL_OUT)/$*/jobs.dump
	if [ "$*" = keygen ]; then $(PYTHON) dv/tb/check_keygen.py $(VL_OUT)/$*/jobs.dump; fi

$(addprefix vl-test-top-,$(VL_MUL)): vl-test-top-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/$*/jobs.dump
	$(call VL_RUN,$*,1) +test=top_$(subst -,_,$*) +dump=$(VL_OUT)/$*/jobs.dump
	$(PYTHON) dv/tb/kg/kg_check.py $(VL_OUT)/$*/jobs.dump

$(addprefix vl-test-top-,$(VL_KG)): vl-test-top-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/$*/jobs.dump
	$(call VL_RUN,$*,1) +test=$(subst -,_,$*) +dump=$(VL_OUT)/$*/jobs.dump
	if [ -f $(VL_OUT)/$*/jobs.dump ]; then $(PYTHON) dv/tb/kg/kg_check.py $(VL_OUT)/$*/jobs.dump; fi

$(addprefix vl-test-top-,$(VL_KEM_PLAIN)): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,1) +test=$(subst -,_,$*)

$(addprefix vl-test-top-,$(VL_KEM)): vl-test-top-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/$*/jobs.dump
	$(call VL_RUN,$*,1) +test=$(subst -,_,$*) +dump=$(VL_OUT)/$*/jobs.dump
	if [ -f $(VL_OUT)/$*/jobs.dump ]; then \
	  $(PYTHON) dv/tb/kg/kem_check.py --jobs $(KEM_JOBS_$(*:kem-%=%)) $(VL_OUT)/$*/jobs.dump; fi

$(addprefix vl-test-top-,$(VL_PORTS)): vl-test-top-%: $(VL_BIN)
	$(call VL_RUN,$*,6) +test=top_$(subst -,_,$*)

# the job dumps are recomputed outside the simulator as well
$(addprefix vl-test-top-,$(VL_KEM_OP)): vl-test-top-kem-op-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/kem-op-$*/jobs.dump
	$(call VL_RUN,kem-op-$*,1) +test=kem_op +op=$(word 1,$(subst -, ,$*)) \
	  +set=$(word 2,$(subst -, ,$*)) +dump=$(VL_OUT)/kem-op-$*/jobs.dump
	$(PYTHON) dv/tb/kg/kem_check.py --jobs $(KEM_OP_JOBS_$(word 1,$(subst -, ,$*))) \
	  $(VL_OUT)/kem-op-$*/jobs.dump

$(addprefix vl-test-top-,$(VL_KEM_REJECT)): vl-test-top-kem-reject-class-%: $(VL_BIN) venv
	rm -f $(VL_OUT)/kem-reject-class-$*/jobs.dump
	$(call VL_RUN,kem-reject-class-$*,2) +test=kem_reject_one +class=$* \
	  +dump=$(VL_OUT)/kem-reject-class-$*/jobs.dump
	$(PYTHON) dv/tb/kg/kem_check.py --jobs $(KEM_REJECT_JOBS_$*) \
	  $(VL_OUT)/kem-reject-class-$*/jobs.dump
