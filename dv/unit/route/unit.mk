ROUTE_BUILD := $(BUILD)/route
ROUTE_SEEDS := 1 2
ROUTE_SOURCES := rtl/lib/dpk_pkg.sv rtl/lib/dpk_fifo.sv rtl/seq/dpk_seq_pkg.sv \
	rtl/top/dpk_route_reader.sv rtl/top/dpk_route_align.sv rtl/top/dpk_route.sv \
	dv/chk/dpk_fifo_chk.sv dv/chk/dpk_route_align_chk.sv dv/chk/dpk_route_chk.sv \
	dv/unit/route/tb_dpk_route.sv

UNIT_TESTS += test-route

.PHONY: test-route
test-route:
	for seed in $(ROUTE_SEEDS); do \
	  $(SIM) $(ROUTE_BUILD) tb_dpk_route $$seed $(ROUTE_SOURCES) || exit 1; \
	done
