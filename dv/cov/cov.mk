COV_OUT := $(BUILD)/cov
COV_MIN_LINES := 90
COV_MIN_BRANCHES := 90
# the code that runs every cycle at -O1, its one-time setup code at -O0
COV_VERILATOR := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user -j 2 \
  -Wno-fatal -Wno-lint -Wno-style
COV_OPT := OPT_FAST=-O1 OPT_SLOW=-O0
# longest first; each is a build and a chain of runs
COV_UNITS := samp mul conv host rm prng cmp rs dma keccak route
VL_UNIT_TESTS := $(addprefix vl-test-unit-,$(COV_UNITS))

.PHONY: coverage coverage-lines $(VL_UNIT_TESTS)

# each unit's build takes the cover points bound into its modules
COV_SUBMODN := dv/cov/dpk_cov_submodn.sv

# build: unit, top module, sources; the compile is a sub-make, which takes its jobs from a calling
# make -j, or runs two on its own
COV_BUILD = mkdir -p $(COV_OUT)/unit/$(1) && rm -f $(COV_OUT)/unit/$(1)/$(2).*.dat && \
  jobs=$$(case " $$MAKEFLAGS" in *jobserver*) ;; *) echo -j2 ;; esac); \
  if ! { $(COV_VERILATOR) --top-module $(2) -Mdir $(COV_OUT)/unit/$(1)/$(2) $(3) && \
    $(MAKE) $$jobs -C $(COV_OUT)/unit/$(1)/$(2) -f V$(2).mk $(COV_OPT); } \
    > $(COV_OUT)/unit/$(1)/$(2).build.log 2>&1; then \
    tail -n 30 $(COV_OUT)/unit/$(1)/$(2).build.log; exit 1; \
  fi; \
  if grep -q -- '-march=native' $(COV_OUT)/unit/$(1)/$(2)/*.mk; then \
    echo "FAIL -march=native in the build of $(2)"; exit 1; \
  fi

# run: unit, top module, seed, plusargs; passes on exit 0 and a PASS line, as in the simulator
COV_RUN = if ! $(COV_OUT)/unit/$(1)/$(2)/V$(2) +verilator+seed+$(3) \
    +verilator+coverage+file+$(COV_OUT)/unit/$(1)/$(2).$(3).dat $(4) \
    > $(COV_OUT)/unit/$(1)/$(2).$(3).log 2>&1 || ! grep -q '^PASS' $(COV_OUT)/unit/$(1)/$(2).$(3).log; then \
    tail -n 30 $(COV_OUT)/unit/$(1)/$(2).$(3).log; echo "FAIL $(2) seed $(3)"; exit 1; \
  fi

# merge of a unit's runs into $(COV_OUT)/unit-NAME.dat
COV_MERGE = verilator_coverage --write $(COV_OUT)/unit-$(1).dat $(COV_OUT)/unit/$(1)/*.dat

vl-test-unit-host:
	rm -f $(COV_OUT)/unit-host.dat
	$(call COV_BUILD,host,tb_dpk_host,$(HOST_SOURCES) dv/cov/dpk_cov_host.sv)
	for seed in $(HOST_SEEDS); do $(call COV_RUN,host,tb_dpk_host,$$seed,) || exit 1; done
	$(call COV_MERGE,host)

vl-test-unit-dma:
	rm -f $(COV_OUT)/unit-dma.dat
	$(call COV_BUILD,dma,dpk_dma_tb,-f dv/unit/dma/files.f dv/cov/dpk_cov_dma.sv)
	$(call COV_RUN,dma,dpk_dma_tb,$(SEED),)
	$(call COV_BUILD,dma,dpk_lib_tb,-f dv/unit/dma/lib_files.f)
	$(call COV_RUN,dma,dpk_lib_tb,$(SEED),)
	$(call COV_MERGE,dma)

vl-test-unit-prng: venv
	rm -f $(COV_OUT)/unit-prng.dat
	mkdir -p $(PRNG_BUILD)
	$(PYTHON) dv/unit/prng/keccak_p400.py --out $(PRNG_BUILD)/vectors --sets 4 --steps 12 --seed $(SEED)
	$(call COV_BUILD,prng,dpk_prng_tb,$(PRNG_SOURCES))
	$(call COV_RUN,prng,dpk_prng_tb,$(SEED),+vectors=$(PRNG_BUILD)/vectors)
	$(call COV_MERGE,prng)

vl-test-unit-keccak: venv
	rm -f $(COV_OUT)/unit-keccak.dat
	mkdir -p $(KECCAK_OUT)
	$(PYTHON) dv/unit/keccak/keccak_cases.py --seed 1 --out $(KECCAK_OUT)/cases.hex
	$(call COV_BUILD,keccak,dpk_hpc3_tb,-f dv/unit/keccak/hpc3.f)
	$(call COV_RUN,keccak,dpk_hpc3_tb,1,)
	$(call COV_BUILD,keccak,dpk_keccak_tb,-f dv/unit/keccak/keccak.f)
	for seed in $(KECCAK_SEEDS); do \
	  $(call COV_RUN,keccak,dpk_keccak_tb,$$seed,+cases=$(KECCAK_OUT)/cases.hex) || exit 1; \
	done
	$(call COV_MERGE,keccak)

# the exhaustive 4-bit SubModN runs take over 40 minutes in Verilator against a minute in the
# simulator, so the coverage runs take the full-width ones alone
vl-test-unit-conv:
	rm -f $(COV_OUT)/unit-conv.dat
	$(call COV_BUILD,conv,tb_conv_submodn,$(CONV_SRC) $(COV_SUBMODN) dv/unit/conv/tb_conv_submodn.sv)
	$(call COV_RUN,conv,tb_conv_submodn,3,+spacing +n=17669)
	$(call COV_RUN,conv,tb_conv_submodn,4,+spacing +n=57637)
	$(call COV_BUILD,conv,tb_conv,$(CONV_SRC) $(COV_SUBMODN) dv/unit/conv/tb_conv.sv)
	$(call COV_RUN,conv,tb_conv,1,+n=17669)
	$(call COV_RUN,conv,tb_conv,2,+n=57637)
	$(call COV_RUN,conv,tb_conv,3,+n=67)
	$(call COV_MERGE,conv)

vl-test-unit-samp: venv
	rm -f $(COV_OUT)/unit-samp.dat
	$(PYTHON) dv/unit/samp/samp_model.py dv/tests/cases/samp_cases.txt $(SAMP_OUT)/cases
	$(PYTHON) dv/unit/samp/samp_model.py dv/tests/cases/samp_word_cases.txt $(SAMP_OUT)/word_cases
	$(call COV_BUILD,samp,tb_samp,$(SAMP_SRC) $(COV_SUBMODN) dv/cov/dpk_cov_samp.sv dv/unit/samp/tb_samp.sv)
	$(call COV_RUN,samp,tb_samp,1,+cases=$(SAMP_OUT)/cases)
	$(call COV_RUN,samp,tb_samp,2,+cases=$(SAMP_OUT)/cases +rand_gap=3)
	$(call COV_RUN,samp,tb_samp,3,+cases=$(SAMP_OUT)/word_cases +rand_gap=3)
	$(call COV_RUN,samp,tb_samp,4,+cases=$(SAMP_OUT)/word_cases +no_gaps)
	$(call COV_RUN,samp,tb_samp,5,+cases=$(SAMP_OUT)/word_cases +keccak_pace)
	$(call COV_RUN,samp,tb_samp,6,+cases=$(SAMP_OUT)/word_cases +rand_gap=3 +en_gap)
	$(call COV_RUN,samp,tb_samp,7,+cases=$(SAMP_OUT)/cases +rand_gap=3 +en_gap)
	$(call COV_MERGE,samp)

# every run of the simulator's list, each on its own seed
vl-test-unit-mul: venv $(MUL_OUT)/cases/.done
	rm -f $(COV_OUT)/unit-mul.dat
	$(call COV_BUILD,mul,dpk_mul_tb,-f $(MUL_DIR)/tb.f $(COV_SUBMODN) dv/cov/dpk_cov_mul.sv \
	  dv/cov/dpk_cov_mul_ctrl.sv)
	while read -r run case seed args; do \
	  case "$$run" in ''|'#'*) continue ;; esac; \
	  $(call COV_RUN,mul,dpk_mul_tb,$$seed,+case=$(MUL_OUT)/cases/$$case $$args) || exit 1; \
	done < $(MUL_DIR)/runs.txt
	$(call COV_MERGE,mul)

vl-test-unit-rm: test-rm-model
	rm -f $(COV_OUT)/unit-rm.dat
	$(call COV_BUILD,rm,tb_rm,$(RM_SRC) dv/unit/rm/tb_rm.sv)
	$(call COV_RUN,rm,tb_rm,1,+cases=$(RM_OUT)/cases)
	$(call COV_RUN,rm,tb_rm,2,+cases=$(RM_OUT)/cases +rand_gap=4 +ready_gap=3 +sym_gap=3 +en_gap=16)
	$(call COV_MERGE,rm)

vl-test-unit-rs: venv
	rm -f $(COV_OUT)/unit-rs.dat
	$(PYTHON) dv/unit/rs/rs_model.py dv/tests/cases/rs_cases.txt $(RS_OUT)/cases
	$(call COV_BUILD,rs,tb_rs,$(RS_SRC) dv/unit/rs/tb_rs.sv)
	$(call COV_RUN,rs,tb_rs,1,+cases=$(RS_OUT)/cases)
	$(call COV_RUN,rs,tb_rs,2,+cases=$(RS_OUT)/cases +gaps=1)
	$(call COV_MERGE,rs)

vl-test-unit-cmp:
	rm -f $(COV_OUT)/unit-cmp.dat
	$(call COV_BUILD,cmp,tb_cmp,$(CMP_SRC) dv/cov/dpk_cov_cmp.sv dv/unit/cmp/tb_cmp.sv)
	$(call COV_RUN,cmp,tb_cmp,1,)
	$(call COV_RUN,cmp,tb_cmp,2,+gaps=1)
	$(call COV_MERGE,cmp)

vl-test-unit-route:
	rm -f $(COV_OUT)/unit-route.dat
	$(call COV_BUILD,route,tb_dpk_route,$(ROUTE_SOURCES))
	for seed in $(ROUTE_SEEDS); do $(call COV_RUN,route,tb_dpk_route,$$seed,) || exit 1; done
	$(call COV_MERGE,route)

# every unit and top-level run merged; the top-level list is read after all includes
COV_DATA = $(patsubst vl-test-%,$(COV_OUT)/%.dat,$(VL_UNIT_TESTS) $(VL_TOP_TESTS))

.SECONDEXPANSION:
COV_REPORT = verilator_coverage --write $(COV_OUT)/merged.dat --write-info $(COV_OUT)/merged.info \
	  $(COV_DATA) && \
	python3 dv/cov/cov_report.py --rtl $(RTL_LIST) --exclusions dv/cov/exclusions.txt \
	  --info $(COV_OUT)/merged.info --dat $(COV_OUT)/merged.dat --points dv/cov/points.txt \
	  --inputs $(COV_DATA) --min-lines $(COV_MIN_LINES) --min-branches $(COV_MIN_BRANCHES) \
	  --uncovered $(COV_OUT)/uncovered.txt

# lines, branches and every cover point; the top-level build is named first so that it starts at
# once, the unit runs fill the slots while it compiles, and the longest top-level runs start as
# soon as it is done
coverage: $(VL_BIN) $$(VL_UNIT_TESTS) \
  $$(foreach run,$$(VL_TOP_FIRST),$$(filter $$(run),$$(VL_TOP_TESTS))) $$(VL_TOP_TESTS)
	$(COV_REPORT)

# the same runs and thresholds, with a cover point that has no hit reported but not failed
coverage-lines: $$(VL_TOP_TESTS) $$(VL_UNIT_TESTS)
	$(COV_REPORT) --points-not-required
