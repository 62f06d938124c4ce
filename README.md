# Dupion-KEM

Dupion-KEM is a first-order masked HQC key-encapsulation engine for a secure element. Firmware posts
128-byte descriptors to 16 per-context rings, and the block runs one HQC-structured job at a time with
every secret held as two Boolean shares. The specification is `doc/interface.rst`.

```
            AXI4-Lite                                         entropy   key port
               |                                                 |         ^
        +------v------+   +---------+   +-----------------------v---------+---------+
irq <---|  dpk_host   |-->| dpk_seq |-->|   dpk_prng   dpk_keccak   dpk_conv          |
alarm ->| regs, rings |   | program |   |   dpk_samp   dpk_mul x4   dpk_rm dpk_rs    |
        | admission   |   | enables |   |   dpk_cmp                                 |
        +------+------+   +----+----+   +-----------------+-------------------------+
               |               |                          |
        +------v---------------v--------------------------v-------------------------+
        |  dpk_route: stream and RAM multiplexers, scratch, RAM readers              |
        |  RAMs: dense x4, accumulator x2, coefficient x2, ciphertext, scratch x2     |
        +------+---------------------------------------------------------------------+
               |
        +------v------+
        |   dpk_dma   |---> AXI4 manager, 64-bit
        +-------------+
```

## Features

FEATURES

## Measured results

RESULTS

## Known issues

KNOWN

## Build and test

The test command, which CI runs on a clean clone through `.ci/run`:

```
make ci
```

It builds a Python environment for the independent checks (`make venv`), then runs `make lint elab`,
`make test` and `make mutants`. The team's tools are named only in `tools/`; `tools/README.rst` gives their
versions and which step each runs.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped design, waivers in `rtl/lint.vlt` |
| `make elab` | synthesis elaboration of the whole design: no latch, loop, undriven or multiply driven net |
| `make test` | unit and top-level tests on fixed seeds, from random initial register state |
| `make mutants` | the drawn one-line faults of each unit whose tests pass (`dv/mutants/mutants.tsv`) |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder per unit, `rtl/dpk.f` for simulation and `rtl/dpk_syn.f` for synthesis |
| `dv/` | bound checkers (`dv/chk`), unit testbenches (`dv/unit`), the top-level testbench (`dv/tb`), the C reference model (`dv/model`), mutants, test inputs (`dv/tests`) |
| `doc/` | specification, design review, test plan |
| `sw/include/` | register header |
| `syn/` | timing constraints |
| `tools/` | tool include, simulation wrapper, tool notes |
