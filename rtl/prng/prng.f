rtl/prng/dpk_prng_pkg.sv
rtl/prng/dpk_prng_round.sv
rtl/prng/dpk_prng_core.sv
rtl/prng/dpk_prng_health.sv
rtl/prng/dpk_prng_draw_slot.sv
rtl/prng/dpk_prng_draw.sv
rtl/prng/dpk_prng.sv
