[options]
mode prove
timeout 600
vcd_sim on

[engines]
# scorr merges every register pair that agrees from reset on, so pdr is left with the pair the
# mutant changed
abc scorr; pdr

[script]
read_slang -f gold.f --top dpk_host_param_check
hierarchy -top dpk_host_param_check
proc
flatten
rename dpk_host_param_check dpk_eq_gold
design -stash gold

read_slang -f mutant.f --top dpk_host_param_check
hierarchy -top dpk_host_param_check
proc
flatten
rename dpk_host_param_check dpk_eq_gate
design -stash gate

design -copy-from gold -as dpk_eq_gold dpk_eq_gold
design -copy-from gate -as dpk_eq_gate dpk_eq_gate
miter -equiv -flatten dpk_eq_gold dpk_eq_gate dpk_eq_miter
read_verilog -formal dpk_eq_top.v
prep -top dpk_eq_top
setundef -undriven -anyseq
async2sync

[files]
gold.f ${EQ_DIR}/gold.f
mutant.f ${EQ_DIR}/mutant.f
dv/mutants/eq/dpk_eq_top.v
