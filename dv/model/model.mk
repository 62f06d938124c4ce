MODEL_OUT := $(BUILD)/model
MODEL_C := dv/model/dpk_model_keccak.c dv/model/dpk_model_ring.c dv/model/dpk_model_samp.c \
	dv/model/dpk_model_code.c dv/model/dpk_model_job.c dv/model/dpk_model_twin.c
MODEL_H := dv/model/dpk_model.h dv/model/dpk_model_int.h
MODEL_DPI_C := dv/model/dpk_model_dpi.c $(MODEL_C)
MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra
MODEL_SVDPI = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

UNIT_TESTS += test-model test-hqc-sizes test-conformance

.PHONY: test-model test-hqc-sizes test-conformance model-lib model-dpi model-dpi-archive

model-lib: $(MODEL_OUT)/libdpk_model.so

model-dpi: $(MODEL_OUT)/dpk_model_dpi.so

$(MODEL_OUT)/libdpk_model.so: $(MODEL_C) $(MODEL_H)
	mkdir -p $(MODEL_OUT)
	gcc $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_C)

# the wrapper is compiled against the prototype that the testbench declares, so a change on either
# side fails here
$(MODEL_OUT)/proto/Vdpk_model_proto__Dpi.h: dv/model/dpk_model_proto.sv dv/tb/dpk_tb_model.svh \
		dv/tb/dpk_tb_model_twin.svh dv/tb/fault/top_fault_model.svh
	mkdir -p $(MODEL_OUT)/proto
	verilator --cc +define+DPK_MODEL -Idv/tb --Mdir $(MODEL_OUT)/proto --top-module dpk_model_proto \
		dv/model/dpk_model_proto.sv

$(MODEL_OUT)/dpk_model_dpi.so: $(MODEL_DPI_C) $(MODEL_H) $(MODEL_OUT)/proto/Vdpk_model_proto__Dpi.h
	gcc $(MODEL_CFLAGS) -fPIC -shared -I$(MODEL_SVDPI) \
		-include $(MODEL_OUT)/proto/Vdpk_model_proto__Dpi.h -o $@ $(MODEL_DPI_C)

test-model: venv $(MODEL_OUT)/libdpk_model.so $(MODEL_OUT)/dpk_model_dpi.so
	$(PYTHON) dv/model/test_model.py --lib $(MODEL_OUT)/libdpk_model.so \
		--dpi-cases $(MODEL_OUT)/dpi_cases.txt
	$(SIM) $(MODEL_OUT)/sim dpk_model_dpi_tb $(SEED) +define+DPK_MODEL +incdir+dv/tb dv/model/dpk_model_dpi_tb.sv \
		$(MODEL_DPI_C) \
		+cases=$(MODEL_OUT)/dpi_cases.txt

# the package's sizes alone, so a package that is not the standard's fails under a name of its own
test-hqc-sizes: venv
	$(PYTHON) dv/model/test_conformance.py --sizes-only

test-conformance: venv $(MODEL_OUT)/libdpk_model.so
	$(PYTHON) dv/model/test_conformance.py --lib $(MODEL_OUT)/libdpk_model.so

# the same wrapper as an archive for the Verilator build, which would compile C sources as C++
MODEL_DPI_A := $(MODEL_OUT)/vl/libdpk_model_dpi.a

model-dpi-archive: $(MODEL_DPI_A)

$(MODEL_DPI_A): $(MODEL_DPI_C) $(MODEL_H) $(MODEL_OUT)/proto/Vdpk_model_proto__Dpi.h
	rm -rf $(MODEL_OUT)/vl
	mkdir -p $(MODEL_OUT)/vl
	for file in $(MODEL_DPI_C); do \
	  gcc $(MODEL_CFLAGS) -I$(MODEL_SVDPI) -include $(MODEL_OUT)/proto/Vdpk_model_proto__Dpi.h \
	    -c -o $(MODEL_OUT)/vl/$$(basename $$file .c).o $$file || exit 1; \
	done
	ar rcs $@ $(MODEL_OUT)/vl/*.o
