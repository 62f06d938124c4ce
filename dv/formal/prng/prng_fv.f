dpk_pkg.sv
dpk_prng_pkg.sv
dpk_prng_round.sv
dpk_prng_core.sv
dpk_prng_health.sv
dpk_prng_draw_slot_fv.sv
dpk_prng_draw.sv
dpk_prng.sv
dpk_fv_reset.sv
dpk_prng_fv.sv
