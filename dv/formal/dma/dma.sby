[tasks]
flight yices
read
write
reach cover yices
reach_read cover yices

[options]
flight: mode prove
flight: depth 12
read: mode prove
read: depth 6
write: mode prove
write: depth 4
reach: depth 24
reach_read: depth 20
cover: mode cover

[engines]
# yices stalls on the write induction at length 4, which bitwuzla closes in under a minute
read: smtbmc bitwuzla
write: smtbmc bitwuzla
yices: smtbmc yices

[script]
flight: read_slang -G CheckRead=0 -G CheckWrite=0 --top dpk_dma_fv -f dma_fv.f
read: read_slang -G CheckWrite=0 --top dpk_dma_fv -f dma_fv.f
write: read_slang -G CheckFlight=0 -G CheckRead=0 -G CheckDrain=0 --top dpk_dma_fv -f dma_fv.f
reach: read_slang --top dpk_dma_fv -f dma_fv.f
reach_read: read_slang -G RdDepth=2 -G MaxWords=2 --top dpk_dma_fv -f dma_fv.f
prep -top dpk_dma_fv
memory_map
opt -full
async2sync

[files]
dv/formal/dpk_fv_reset.sv
dv/formal/dma/dma_fv.f
rtl/lib/dpk_pkg.sv
rtl/lib/dpk_fifo.sv
rtl/lib/dpk_ram_1r1w.sv
rtl/dma/dpk_dma_pkg.sv
dv/formal/dma/dpk_clk_gate_fv.sv
rtl/dma/dpk_dma_req.sv
rtl/dma/dpk_dma_rdbuf.sv
rtl/dma/dpk_dma_rd.sv
rtl/dma/dpk_dma_wr.sv
rtl/dma/dpk_dma.sv
dv/formal/dma/dpk_dma_fv.sv
