[tasks]
keyport port
reach port cover
select result
reach_select result cover

[options]
keyport: mode prove
keyport: depth 3
select: mode prove
select: depth 2
cover: mode cover
reach: depth 24
reach_select: depth 42
cover: vcd_sim on

[engines]
port: smtbmc bitwuzla
result: smtbmc bitwuzla

[script]
port: read_slang --top dpk_cmp_fv -f cmp_fv.f
port: prep -top dpk_cmp_fv
result: read_slang --top dpk_cmp_select_fv -f select_fv.f
result: prep -top dpk_cmp_select_fv
# the command decode becomes a rom, whose contents an induction step would otherwise leave free
memory_map
async2sync

[files]
dv/formal/dpk_fv_reset.sv
port: dv/formal/cmp/cmp_fv.f
result: dv/formal/cmp/select_fv.f
rtl/lib/dpk_pkg.sv
rtl/lib/dpk_hpc3_and.sv
rtl/cmp/dpk_cmp_pkg.sv
rtl/cmp/dpk_cmp_zero.sv
rtl/cmp/dpk_cmp_pass.sv
rtl/cmp/dpk_cmp.sv
port: dv/formal/cmp/dpk_cmp_fv.sv
result: dv/formal/cmp/dpk_cmp_select_fv.sv
