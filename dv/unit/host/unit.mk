HOST_BUILD := $(BUILD)/host
HOST_SEEDS := 1 2
HOST_SOURCES := rtl/lib/dpk_pkg.sv rtl/lib/dpk_rst_sync.sv rtl/lib/dpk_sync2.sv \
	rtl/lib/dpk_pulse_catch.sv -f rtl/host/host.f dv/chk/dpk_host_chk.sv \
	dv/chk/dpk_pulse_catch_chk.sv dv/unit/host/dpk_host_tb_dma.sv dv/unit/host/dpk_host_tb_seq.sv \
	+incdir+dv/unit/host dv/tb/dpk_tb_pkg.sv dv/unit/host/tb_dpk_host.sv

UNIT_TESTS += test-host

.PHONY: test-host
test-host:
	for seed in $(HOST_SEEDS); do \
	  $(SIM) $(HOST_BUILD) tb_dpk_host $$seed $(HOST_SOURCES) || exit 1; \
	done
